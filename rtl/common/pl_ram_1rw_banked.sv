// Single-port RAM from one-port macros

module pl_ram_1rw_banked #(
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

  // Macro tiling
  localparam int unsigned MACRO_WIDTH = 32;
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned ROW_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned BANK_SLOTS = 2 ** BANK_W;
  localparam int unsigned FULL_ADDR_W = ROW_W + BANK_W;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

  logic [FULL_ADDR_W-1:0] location;
  logic [     BANK_W-1:0] bank_select;
  logic [   PADDED_W-1:0] write_padded;
  logic                   read_request;

  logic                   read_pending_q;
  logic [     BANK_W-1:0] read_bank_q;
  logic [      WIDTH-1:0] read_held_q;
  logic [   PADDED_W-1:0] bank_data      [BANK_SLOTS];
  logic [      WIDTH-1:0] macro_data;

  // Split the address into bank and row
  always_comb begin
    location = '0;
    location[ADDR_W-1:0] = addr;
    write_padded = '0;
    write_padded[WIDTH-1:0] = write_data;
  end

  assign bank_select = location[FULL_ADDR_W-1:ROW_W];
  assign read_request = enable && !write_enable;

  // Macro array, one bank per row group
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic bank_enable;

    assign bank_enable = enable && (bank_select == BANK_W'(bank));

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (bank_enable),
          .we_in  (write_enable),
          .addr_in(location[ROW_W-1:0]),
          .wd_in  (write_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .rd_out (bank_data[bank][column*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  // Tie off the bank slots past the last bank, so the read select covers its whole range
  for (genvar slot = BANKS; slot < BANK_SLOTS; slot++) begin : g_unused_bank
    assign bank_data[slot] = '0;
  end

  // Track the read issued last cycle
  always_ff @(posedge clk) begin
    read_pending_q <= read_request;
  end

  always_ff @(posedge clk) begin
    if (read_request) begin
      read_bank_q <= bank_select;
    end
  end

  assign macro_data = bank_data[read_bank_q][WIDTH-1:0];

  // Keep the last read, because macro outputs are unknown after an idle or write cycle
  always_ff @(posedge clk) begin
    if (read_pending_q) begin
      read_held_q <= macro_data;
    end
  end

  assign read_data = read_pending_q ? macro_data : read_held_q;

endmodule
