// Single-port RAM wrapper

module pl_ram_1rw #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

  // Behavioural array in place of a one-port PDK macro
  logic [WIDTH-1:0] memory_q[DEPTH];

  // Write cycle
  always_ff @(posedge clk) begin
    if (enable && write_enable) begin
      memory_q[addr] <= write_data;
    end
  end

  // A write cycle leaves read_data unchanged, as the one-port macros do not define it.
  always_ff @(posedge clk) begin
    if (enable && !write_enable) begin
      read_data <= memory_q[addr];
    end
  end

endmodule
