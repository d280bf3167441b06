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

  // Arrays over this size are built from macros where the build provides them
`ifdef PL_RAM_MACROS
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_MACROS = (WIDTH * DEPTH) > FLOP_MAX_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macros
`ifdef PL_RAM_MACROS
    pl_ram_1r1w_banked #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_banked (
        .clk         (clk),
        .read_enable (read_enable),
        .read_addr   (read_addr),
        .read_data   (read_data),
        .write_enable(write_enable),
        .write_addr  (write_addr),
        .write_data  (write_data)
    );
`endif
  end else begin : g_flops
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
  end

endmodule
