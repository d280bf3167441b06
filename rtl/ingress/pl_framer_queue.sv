// Framer message queue

module pl_framer_queue
  import pl_pkg::*;
#(
    parameter int unsigned WIDTH = $bits(pl_msg_t),
    parameter int unsigned DEPTH = 4
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 push,
    input  logic [    WIDTH-1:0] push_data,
    input  logic [SESSION_W-1:0] push_session,
    input  logic                 pop,
    output logic                 head_valid,
    output logic [    WIDTH-1:0] head_data,
    output logic                 next_valid,
    output logic [SESSION_W-1:0] next_session,
    output logic                 full
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  logic                 empty;
  logic [   CountW-1:0] count;
  logic [SESSION_W-1:0] session_q   [DEPTH];
  logic [   CountW-1:0] write_index;

  // Message storage
  pl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (head_data),
      .empty    (empty),
      .full     (full),
      .count    (count)
  );

  // Keep the queued sessions in order, so the arbiter can see the entry behind the head
  assign write_index = count - CountW'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        session_q[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (push && !(full && !pop) && write_index == CountW'(entry)) begin
          session_q[entry] <= push_session;
        end else if (pop && entry < DEPTH - 1) begin
          session_q[entry] <= session_q[entry+1];
        end
      end
    end
  end

  assign head_valid   = !empty;
  assign next_valid   = count > CountW'(1);
  assign next_session = session_q[1];

endmodule
