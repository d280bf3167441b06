// Flop FIFO

module pl_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic [  WIDTH-1:0] pop_data,
    output logic               empty,
    output logic               full,
    output logic [COUNT_W-1:0] count
);

  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [ADDR_W-1:0] write_addr_q;
  logic [ADDR_W-1:0] read_addr_q;
  logic [COUNT_W-1:0] count_q;
  logic empty_q;
  logic full_q;

  logic write_enable;
  logic read_enable;
  logic count_enable;
  logic [COUNT_W-1:0] count_next;

  // Qualify requests
  assign write_enable = push && (!full_q || pop);
  assign read_enable  = pop && !empty_q;
  assign count_enable = write_enable != read_enable;
  assign count_next   = write_enable ? count_q + 1'b1 : count_q - 1'b1;

  // Storage, no reset on data
  always_ff @(posedge clk) begin
    if (write_enable) begin
      storage_q[write_addr_q] <= push_data;
    end
  end

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_q <= '0;
    end else if (write_enable) begin
      write_addr_q <= (write_addr_q == LAST_ADDR) ? '0 : write_addr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_addr_q <= '0;
    end else if (read_enable) begin
      read_addr_q <= (read_addr_q == LAST_ADDR) ? '0 : read_addr_q + 1'b1;
    end
  end

  // Occupancy and flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      empty_q <= 1'b1;
      full_q  <= 1'b0;
    end else if (count_enable) begin
      count_q <= count_next;
      empty_q <= count_next == '0;
      full_q  <= count_next == FULL_COUNT;
    end
  end

  assign pop_data = storage_q[read_addr_q];
  assign empty = empty_q;
  assign full = full_q;
  assign count = count_q;

endmodule
