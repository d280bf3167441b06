// Egress session checker

module pl_egress_session_checker
  import pl_pkg::*;
#(
    parameter int unsigned DEPTH   = EGRESS_FIFO_DEPTH,
    parameter int unsigned INDEX_W = $clog2(DEPTH)
) (
    input logic                         clk,
    input logic                         rst_n,
    input pl_kill_state_t               kill_state,
    input logic                         write_valid,
    input logic                         write_dead,
    input logic           [INDEX_W-1:0] write_index,
    input logic           [INDEX_W-1:0] read_index,
    input logic           [INDEX_W-1:0] rsp_index,
    input logic           [INDEX_W-1:0] unwind_index,
    input logic           [  DEPTH-1:0] valid,
    input logic           [  DEPTH-1:0] dead,
    input logic           [  DEPTH-1:0] rsp_pending,
    input logic           [  DEPTH-1:0] unwind_pending,
    input logic                         head_gate,
    input pl_msg_t                      head_msg,
    input logic                         head_start,
    input logic                         beat_load,
    input logic                         head_started,
    input logic                         ack_push,
    input logic                         killed_push,
    input logic                         unwind_valid,
    input logic                         unwind_ready,
    input logic                         pop,
    input logic                         hold
);

  logic [DEPTH-1:0] responded_q;
  logic [DEPTH-1:0] unwound_q;
  logic             head_tripped;
  logic             head_cancel_only;
  logic             head_order;
  logic             unwind_taken;

  assign unwind_taken = unwind_valid && unwind_ready;

  // Track the response and unwind of every entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      responded_q <= '0;
      unwound_q   <= '0;
    end else begin
      if (ack_push) begin
        responded_q[read_index] <= 1'b1;
      end
      if (killed_push) begin
        responded_q[rsp_index] <= 1'b1;
      end
      if (unwind_taken) begin
        unwound_q[unwind_index] <= 1'b1;
      end
      if (pop) begin
        responded_q[read_index] <= 1'b0;
        unwound_q[read_index]   <= 1'b0;
      end
    end
  end

  // Write only into a free entry
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> !valid[write_index])
  else $error("pl_egress_session_checker: write into an occupied entry (FIFO overflow)");

  assert property (@(posedge clk) disable iff (!rst_n) write_dead |-> write_valid)
  else $error("pl_egress_session_checker: dead flag without a write");

  // Check that a closed-scope write is queued dead and owes a reject and an unwind
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && write_dead |=> valid[$past(write_index)] && dead[$past(write_index)]
      && rsp_pending[$past(write_index)] && unwind_pending[$past(write_index)])
  else $error("pl_egress_session_checker: closed-scope write not queued dead");

  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && !write_dead |=> valid[$past(write_index)] && !dead[$past(write_index)])
  else $error("pl_egress_session_checker: open-scope write queued dead");

  // Keep reject and unwind owed only by dead entries
  assert property (@(posedge clk) disable iff (!rst_n) ((rsp_pending | unwind_pending) & ~dead) == '0)
  else $error("pl_egress_session_checker: reject or unwind owed by a live entry");

  // Remove a dead head as soon as its reject and unwind are passed on
  assert property (@(posedge clk) disable iff (!rst_n)
      valid[read_index] && dead[read_index] && !rsp_pending[read_index]
      && !unwind_pending[read_index] |-> pop)
  else $error("pl_egress_session_checker: finished dead entry held at the head");

  assert property (@(posedge clk) disable iff (!rst_n)
      valid[read_index] && head_gate |-> !dead[read_index])
  else $error("pl_egress_session_checker: gate cancel dead");

  // Check exactly one response per strategy entry
  assert property (@(posedge clk) disable iff (!rst_n) ack_push |-> !responded_q[read_index])
  else $error("pl_egress_session_checker: second response for an entry at start");

  assert property (@(posedge clk) disable iff (!rst_n)
      killed_push |-> !responded_q[rsp_index] && dead[rsp_index])
  else $error("pl_egress_session_checker: KILLED response for a live or answered entry");

  assert property (@(posedge clk) disable iff (!rst_n)
      pop && !head_gate |-> responded_q[read_index])
  else $error("pl_egress_session_checker: strategy entry left without a response");

  assert property (@(posedge clk) disable iff (!rst_n) pop && head_gate |-> !responded_q[read_index])
  else $error("pl_egress_session_checker: gate cancel got a response");

  // Check exactly one unwind per dead entry and none for sent ones
  assert property (@(posedge clk) disable iff (!rst_n)
      unwind_taken |-> dead[unwind_index] && !unwound_q[unwind_index])
  else $error("pl_egress_session_checker: unwind of a live or unwound entry");

  assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> unwound_q[read_index] == dead[read_index])
  else $error("pl_egress_session_checker: entry left with wrong unwind count");

  // Check dead entries
  assert property (@(posedge clk) disable iff (!rst_n) dead != '0 |-> (dead & ~valid) == '0)
  else $error("pl_egress_session_checker: dead flag on an empty entry");

  assert property (@(posedge clk) disable iff (!rst_n)
      beat_load && !head_started |-> !dead[read_index])
  else $error("pl_egress_session_checker: dead entry started");

  // Check that no message of a closed scope starts, nor any while held
  assign head_order = (head_msg.mtype == MSG_NEW) || (head_msg.mtype == MSG_REPLACE);
  assign head_tripped = kill_state.port_tripped[head_msg.port]
      || kill_state.account_tripped[head_msg.account]
      || kill_state.session_tripped[head_msg.session]
      || kill_state.global_tripped;
  assign head_cancel_only = kill_state.port_cancel_only[head_msg.port]
      || kill_state.account_cancel_only[head_msg.account]
      || kill_state.session_cancel_only[head_msg.session]
      || kill_state.global_cancel_only;

  assert property (@(posedge clk) disable iff (!rst_n)
      head_start && !head_gate |-> !head_tripped && !(head_order && head_cancel_only))
  else $error("pl_egress_session_checker: message of a closed scope started");

  assert property (@(posedge clk) disable iff (!rst_n) head_start |-> !hold)
  else $error("pl_egress_session_checker: start while held");

  // Queue only strategy messages and gate cancels
  assert property (@(posedge clk) disable iff (!rst_n) valid[read_index] |-> head_msg.mtype inside {
      MSG_NEW, MSG_REPLACE, MSG_CANCEL, MSG_GATE_CANCEL})
  else $error("pl_egress_session_checker: queued message of an unknown type");

  assert property (@(posedge clk) disable iff (!rst_n)
      valid[read_index] |-> head_gate == (head_msg.mtype == MSG_GATE_CANCEL))
  else $error("pl_egress_session_checker: gate flag and type disagree");

endmodule
