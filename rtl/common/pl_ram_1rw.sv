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

  // Arrays over this size are built from macros where the build provides them
`ifdef PL_RAM_MACROS
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_MACROS = (WIDTH * DEPTH) > FLOP_MAX_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macros
`ifdef PL_RAM_MACROS
    pl_ram_1rw_banked #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_banked (
        .clk         (clk),
        .enable      (enable),
        .write_enable(write_enable),
        .addr        (addr),
        .write_data  (write_data),
        .read_data   (read_data)
    );
`endif
  end else begin : g_flops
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
  end

endmodule
