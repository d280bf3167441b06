// Ack-deadline wheel start queue

module pl_ack_wheel_start_queue #(
    parameter  int unsigned TIMER_W     = 15,
    parameter  int unsigned DUE_W       = 26,
    parameter  int unsigned DEPTH       = 8,
    localparam int unsigned PTR_W       = $clog2(DEPTH),
    localparam int unsigned COUNT_W     = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,
    input  logic               capture,
    input  logic [TIMER_W-1:0] capture_timer,
    input  logic [  DUE_W-1:0] capture_due,
    input  logic               withdraw,
    input  logic [TIMER_W-1:0] withdraw_timer,
    input  logic               take,
    output logic               head_valid,
    output logic [TIMER_W-1:0] head_timer,
    output logic [  DUE_W-1:0] head_due,
    output logic               full,
    output logic               last
);

  typedef struct packed {
    logic [TIMER_W-1:0] timer;
    logic [DUE_W-1:0]   due;
  } start_t;

  start_t [  DEPTH-1:0] entry_q;
  logic   [  DEPTH-1:0] live_q;
  logic   [  PTR_W-1:0] read_q;
  logic   [  PTR_W-1:0] write_q;
  logic   [COUNT_W-1:0] count_q;
  logic                 pop;
  logic                 capture_live;

  assign head_valid = count_q != '0 && live_q[read_q];
  assign head_timer = entry_q[read_q].timer;
  assign head_due = entry_q[read_q].due;
  assign full = count_q == COUNT_W'(DEPTH);
  assign last = count_q == COUNT_W'(DEPTH - 1);

  // Drop a withdrawn start without offering it
  assign pop = count_q != '0 && (!live_q[read_q] || take);

  // A start whose answer comes in the same cycle is queued already withdrawn
  assign capture_live = !(withdraw && withdraw_timer == capture_timer);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
      live_q  <= '0;
    end else if (flush) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
      live_q  <= '0;
    end else begin
      // Withdraw queued starts of an answered timer
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (withdraw && entry_q[i].timer == withdraw_timer) begin
          live_q[i] <= 1'b0;
        end
      end

      if (capture) begin
        live_q[write_q] <= capture_live;
        write_q <= write_q + 1'b1;
      end
      if (pop) begin
        read_q <= read_q + 1'b1;
      end
      if (capture != pop) begin
        count_q <= capture ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      entry_q[write_q] <= '{timer: capture_timer, due: capture_due};
    end
  end

endmodule
