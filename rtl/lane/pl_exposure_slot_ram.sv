// Protected slot RAM

module pl_exposure_slot_ram
  import pl_pkg::*;
  import pl_lane_pkg::*;
#(
    parameter  int unsigned LANE    = 0,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned DATA_W  = $bits(pl_slot_entry_t),
    localparam int unsigned CHECK_W = pl_secded_pkg::check_width(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            exp_ram_read_enable,
    input  logic           [    ADDR_W-1:0] exp_ram_read_addr,
    output pl_slot_entry_t                  ram_exp_read_data,
    output logic                            ram_exp_read_corrected,
    output logic                            ram_exp_read_uncorrectable,
    output logic           [SYNDROME_W-1:0] ram_exp_read_syndrome,
    input  logic                            exp_ram_next_valid,
    input  logic           [    ADDR_W-1:0] exp_ram_next_addr,
    input  logic                            exp_ram_write_enable,
    input  logic           [    ADDR_W-1:0] exp_ram_write_addr,
    input  pl_slot_entry_t                  exp_ram_write_data,
    input  pl_inject_t                      exp_ram_inject,
    output logic                            ram_exp_inject_done,
    output logic                            ram_exp_write_corrected,
    output logic                            ram_exp_write_uncorrectable
);

  if (CHECK_W != SYNDROME_W) begin : g_check_width
    $error("pl_exposure_slot_ram: %0d check bits, but a syndrome of %0d", CHECK_W, SYNDROME_W);
  end

  logic [     CODE_W-1:0]                 read_word;
  logic [     CODE_W-1:0]                 write_word;
  logic [    CHECK_W-1:0]                 write_check;
  logic [     CODE_W-1:0]                 flip_mask;

  // ---------------------------------------------------------------------------
  // Injection
  // ---------------------------------------------------------------------------

  logic                                   inject_match;
  logic                                   inject_apply;
  logic                                   inject_repeat;
  logic                                   inject_hit_q;
  logic [            1:0]                 inject_enable_q;
  logic [            1:0][CODE_POS_W-1:0] inject_position_q;
  logic                                   inject_corrected_q;
  logic                                   inject_uncorrectable_q;
  logic [MEM_INDEX_W-1:0]                 inject_index_q;
  logic [            1:0]                 inject_request_q;
  logic [            1:0]                 flip_valid;
  logic                                   flip_cancel;

  // Match the operation that writes in the next cycle. One arming flips one write,
  // so the register value that took the flips matches nothing more in the write
  // cycle, the last before the register reads 0. A value written over it is a new
  // arming and can match in that cycle, as it can in the other lane.
  assign inject_apply = inject_hit_q && exp_ram_write_enable;
  assign inject_repeat = inject_apply && exp_ram_inject.index == inject_index_q &&
      exp_ram_inject.enable == inject_request_q &&
      exp_ram_inject.position == inject_position_q;
  assign inject_match = exp_ram_next_valid && exp_ram_inject.armed &&
      exp_ram_inject.table_id == MEM_SLOT && exp_ram_inject.lane == 1'(LANE) &&
      exp_ram_inject.index == MEM_INDEX_W'(exp_ram_next_addr) && !inject_repeat;

  // Drop positions past the codeword and cancel equal ones
  for (genvar k = 0; k < 2; k++) begin : g_flip
    assign flip_valid[k] = exp_ram_inject.enable[k] &&
        int'(exp_ram_inject.position[k]) < int'(CODE_W);
  end
  assign flip_cancel = &flip_valid && exp_ram_inject.position[0] == exp_ram_inject.position[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_hit_q <= 1'b0;
    end else begin
      inject_hit_q <= inject_match;
    end
  end

  always_ff @(posedge clk) begin
    if (inject_match) begin
      inject_enable_q        <= flip_valid & {2{!flip_cancel}};
      inject_request_q       <= exp_ram_inject.enable;
      inject_index_q         <= exp_ram_inject.index;
      inject_position_q      <= exp_ram_inject.position;
      inject_corrected_q     <= ^flip_valid;
      inject_uncorrectable_q <= &flip_valid && !flip_cancel;
    end
  end

  // Expand the positions into a codeword mask
  always_comb begin
    for (int i = 0; i < int'(CODE_W); i++) begin
      flip_mask[i] = inject_hit_q &&
          ((inject_enable_q[0] && int'(inject_position_q[0]) == i) ^
           (inject_enable_q[1] && int'(inject_position_q[1]) == i));
    end
  end

  assign ram_exp_inject_done = inject_apply;
  assign ram_exp_write_corrected = inject_apply && inject_corrected_q;
  assign ram_exp_write_uncorrectable = inject_apply && inject_uncorrectable_q;

  // ---------------------------------------------------------------------------
  // Codewords
  // ---------------------------------------------------------------------------

  // Encode the write data, then flip
  pl_secded_enc #(
      .DATA_W(DATA_W)
  ) u_encoder (
      .data (exp_ram_write_data),
      .check(write_check)
  );

  assign write_word = {write_check, exp_ram_write_data} ^ flip_mask;

  pl_ram_1r1w #(
      .WIDTH(CODE_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk         (clk),
      .read_enable (exp_ram_read_enable),
      .read_addr   (exp_ram_read_addr),
      .read_data   (read_word),
      .write_enable(exp_ram_write_enable),
      .write_addr  (exp_ram_write_addr),
      .write_data  (write_word)
  );

  // Correct the read data
  pl_secded_dec #(
      .DATA_W(DATA_W)
  ) u_decoder (
      .data         (read_word[DATA_W-1:0]),
      .check        (read_word[CODE_W-1:DATA_W]),
      .data_out     (ram_exp_read_data),
      .syndrome     (ram_exp_read_syndrome),
      .corrected    (ram_exp_read_corrected),
      .uncorrectable(ram_exp_read_uncorrectable)
  );

endmodule
