// Ack-deadline wheel RAM with forwarding and sweep

module pl_ack_wheel_ram #(
    parameter  int unsigned WIDTH  = 16,
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned BANKS  = 1,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1,
    localparam int unsigned ROWS   = DEPTH / BANKS,
    localparam int unsigned ROW_W  = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              sweep,
    input  logic [ ROW_W-1:0] sweep_row
);

  logic [ BANK_W-1:0] read_bank;
  logic [ BANK_W-1:0] write_bank;
  logic [  ROW_W-1:0] read_row;
  logic [  ROW_W-1:0] write_row;
  logic [ WIDTH-1:0]  bank_out;
  logic [ WIDTH-1:0]  bank_data   [BANKS];
  logic               forward_q;
  logic [ WIDTH-1:0]  forward_data_q;

  // Split addresses into bank and row, banks taking the low bits
  if (BANKS > 1) begin : g_split
    assign read_bank  = read_addr[BANK_W-1:0];
    assign write_bank = write_addr[BANK_W-1:0];
    assign read_row   = read_addr[ADDR_W-1:BANK_W];
    assign write_row  = write_addr[ADDR_W-1:BANK_W];
  end else begin : g_whole
    assign read_bank  = '0;
    assign write_bank = '0;
    assign read_row   = read_addr;
    assign write_row  = write_addr;
  end

  // Banks, all written at once during a sweep
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic              bank_read;
    logic              bank_write;
    logic [ROW_W-1:0]  bank_write_row;
    logic [WIDTH-1:0]  bank_write_data;

    assign bank_read = read_enable && read_bank == BANK_W'(bank);
    assign bank_write = sweep || (write_enable && write_bank == BANK_W'(bank));
    assign bank_write_row = sweep ? sweep_row : write_row;
    assign bank_write_data = sweep ? '0 : write_data;

    pl_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(ROWS)
    ) u_ram (
        .clk         (clk),
        .read_enable (bank_read),
        .read_addr   (read_row),
        .read_data   (bank_data[bank]),
        .write_enable(bank_write),
        .write_addr  (bank_write_row),
        .write_data  (bank_write_data)
    );
  end

  // Remember the bank read, for its data in the next cycle
  if (BANKS > 1) begin : g_select
    logic [BANK_W-1:0] read_bank_q;

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_bank_q <= read_bank;
      end
    end

    assign bank_out = bank_data[read_bank_q];
  end else begin : g_single
    assign bank_out = bank_data[0];
  end

  // A read of a word written in the same cycle gets the old data from the RAM, so the
  // written value is kept for one cycle and used in its place
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_q <= 1'b0;
    end else begin
      forward_q <= read_enable && write_enable && !sweep && write_addr == read_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (write_enable) begin
      forward_data_q <= write_data;
    end
  end

  assign read_data = forward_q ? forward_data_q : bank_out;

endmodule
