// Protected order entry RAM

module pl_order_entry_ram
  import pl_pkg::*;
  import pl_lane_pkg::*;
#(
    parameter  int unsigned HANDLE_DEPTH = NUM_HANDLES / NUM_LANES,
    localparam int unsigned ADDR_W       = (HANDLE_DEPTH > 1) ? $clog2(HANDLE_DEPTH) : 1,
    localparam int unsigned DATA_W       = $bits(pl_order_entry_t),
    localparam int unsigned CHECK_W      = pl_secded_pkg::check_width(DATA_W),
    localparam int unsigned CODE_W       = DATA_W + CHECK_W
) (
    input  logic                                         clk,
    input  logic                                         lane_entry_read_s0,
    input  logic            [ADDR_W-1:0]                 lane_entry_read_index_s0,
    output pl_order_entry_t                              entry_lane_data_s1,
    output pl_mem_status_t                               entry_lane_status_s1,
    input  logic                                         lane_entry_write_s7,
    input  logic            [ADDR_W-1:0]                 lane_entry_write_index_s7,
    input  pl_order_entry_t                              lane_entry_data_s7,
    input  logic            [       1:0]                 inject_entry_enable_s7,
    input  logic            [       1:0][CODE_POS_W-1:0] inject_entry_position_s7
);

  logic [CHECK_W-1:0] write_check_s7;
  logic [ CODE_W-1:0] flip_s7;
  logic [ CODE_W-1:0] write_code_s7;
  logic [ CODE_W-1:0] read_code_s1;
  logic [CHECK_W-1:0] syndrome_s1;
  logic               corrected_s1;
  logic               uncorrectable_s1;

  // Encode the whole entry on every write
  pl_secded_enc #(
      .DATA_W(DATA_W)
  ) u_encoder (
      .data (lane_entry_data_s7),
      .check(write_check_s7)
  );

  // Flip the injected bits after encoding; two equal positions cancel
  for (genvar i = 0; i < CODE_W; i++) begin : g_flip
    assign flip_s7[i] = (inject_entry_enable_s7[0] && inject_entry_position_s7[0] == CODE_POS_W'(i))
        ^ (inject_entry_enable_s7[1] && inject_entry_position_s7[1] == CODE_POS_W'(i));
  end

  assign write_code_s7 = {write_check_s7, lane_entry_data_s7} ^ flip_s7;

  pl_ram_1r1w #(
      .WIDTH(CODE_W),
      .DEPTH(HANDLE_DEPTH)
  ) u_ram (
      .clk         (clk),
      .read_enable (lane_entry_read_s0),
      .read_addr   (lane_entry_read_index_s0),
      .read_data   (read_code_s1),
      .write_enable(lane_entry_write_s7),
      .write_addr  (lane_entry_write_index_s7),
      .write_data  (write_code_s7)
  );

  // Correct the read word; an uncorrectable word passes its data bits unchanged
  pl_secded_dec #(
      .DATA_W(DATA_W)
  ) u_decoder (
      .data         (read_code_s1[DATA_W-1:0]),
      .check        (read_code_s1[CODE_W-1:DATA_W]),
      .data_out     (entry_lane_data_s1),
      .syndrome     (syndrome_s1),
      .corrected    (corrected_s1),
      .uncorrectable(uncorrectable_s1)
  );

  assign entry_lane_status_s1 = '{
          corrected: corrected_s1,
          uncorrectable: uncorrectable_s1,
          syndrome: syndrome_s1
      };

endmodule
