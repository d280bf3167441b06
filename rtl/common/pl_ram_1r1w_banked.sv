// Two-port RAM from register-file macros

module pl_ram_1r1w_banked #(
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

  // Macro tiling
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_DEPTH = (DEPTH > 64) ? 128 : 64;
  localparam int unsigned ROW_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned BANK_SLOTS = 2 ** BANK_W;
  localparam int unsigned FULL_ADDR_W = ROW_W + BANK_W;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

  logic [FULL_ADDR_W-1:0] read_location;
  logic [      ROW_W-1:0] read_row;
  logic [     BANK_W-1:0] read_bank;
  logic                   read_hit;

  logic                   pending_valid_q;
  logic [     ADDR_W-1:0] pending_addr_q;
  logic [      WIDTH-1:0] pending_data_q;
  logic [FULL_ADDR_W-1:0] pending_location;
  logic [   PADDED_W-1:0] pending_padded;

  logic                   read_pending_q;
  logic                   read_bypass_q;
  logic [      WIDTH-1:0] read_held_q;
  logic [      WIDTH-1:0] bypass_data_q;
  logic [      WIDTH-1:0] fresh_data;
  logic [   PADDED_W-1:0] bank_data       [BANK_SLOTS];
  logic [      WIDTH-1:0] macro_data;

  // Split addresses into bank and row
  always_comb begin
    read_location = '0;
    read_location[ADDR_W-1:0] = read_addr;
    pending_location = '0;
    pending_location[ADDR_W-1:0] = pending_addr_q;
    pending_padded = '0;
    pending_padded[WIDTH-1:0] = pending_data_q;
  end

  assign read_row = read_location[ROW_W-1:0];
  assign read_bank = read_location[FULL_ADDR_W-1:ROW_W];

  // Hold each write for one cycle before it reaches the macros. A read of the
  // address then takes the held data instead of the macro, so the macros never
  // have to define a read of the row being written.
  always_ff @(posedge clk) begin
    pending_valid_q <= write_enable;
  end

  always_ff @(posedge clk) begin
    if (write_enable) begin
      pending_addr_q <= write_addr;
      pending_data_q <= write_data;
    end
  end

  assign read_hit = pending_valid_q && (pending_addr_q == read_addr);

  // Macro array, one bank per row group
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic bank_read;
    logic bank_write;

    assign bank_read = read_enable && (read_bank == BANK_W'(bank));
    assign bank_write = pending_valid_q && (pending_location[FULL_ADDR_W-1:ROW_W] == BANK_W'(bank));

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      if (MACRO_DEPTH == 128) begin : g_deep
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (bank_read),
            .raddr_in (read_row),
            .rdata_out(bank_data[bank][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (bank_write),
            .waddr_in (pending_location[ROW_W-1:0]),
            .wdata_in (pending_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end else begin : g_shallow
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (bank_read),
            .raddr_in (read_row),
            .rdata_out(bank_data[bank][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (bank_write),
            .waddr_in (pending_location[ROW_W-1:0]),
            .wdata_in (pending_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end
  end

  // Tie off the bank slots past the last bank, so the read select covers its whole range
  for (genvar slot = BANKS; slot < BANK_SLOTS; slot++) begin : g_unused_bank
    assign bank_data[slot] = '0;
  end

  // Track the read issued last cycle. Only the bypass flag depends on the read
  // address, which tends to arrive late in the cycle.
  always_ff @(posedge clk) begin
    read_pending_q <= read_enable;
    read_bypass_q  <= read_enable && read_hit;
    bypass_data_q  <= pending_data_q;
  end

  // Select the bank of that read. A single bank needs no select, which keeps the
  // select register and its mux off the macro output.
  if (BANKS > 1) begin : g_select
    logic [BANK_W-1:0] read_bank_q;

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_bank_q <= read_bank;
      end
    end

    assign macro_data = bank_data[read_bank_q][WIDTH-1:0];
  end else begin : g_single
    assign macro_data = bank_data[0][WIDTH-1:0];
  end

  assign fresh_data = read_bypass_q ? bypass_data_q : macro_data;

  // Keep the last read, because macro outputs are unknown after an idle cycle
  always_ff @(posedge clk) begin
    if (read_pending_q) begin
      read_held_q <= fresh_data;
    end
  end

  assign read_data = read_pending_q ? fresh_data : read_held_q;

endmodule
