// Simulation model of the fakeram7_256x32 macro

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  logic [31:0] memory_q[256];

  // Write cycle
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      memory_q[addr_in] <= wd_in;
    end
  end

  // Model read data as unknown after an idle or write cycle, so that a user
  // relying on it shows up in four-state simulation.
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= memory_q[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
