// One-read one-write RAM wrapper

module pl_ram_1r1w #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data
);

  // Behavioural array. A PDK macro with the same one-cycle read and old data on a
  // read of the address being written can replace it without touching the ports.
  logic [WIDTH-1:0] memory_q[DEPTH];

  // Write port
  always_ff @(posedge clk) begin
    if (write_enable) begin
      memory_q[write_addr] <= write_data;
    end
  end

  // Read port, data held while not enabled
  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_data <= memory_q[read_addr];
    end
  end

endmodule
