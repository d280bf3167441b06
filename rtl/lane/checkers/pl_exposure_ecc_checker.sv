// Slot ECC checker

module pl_exposure_ecc_checker
  import pl_pkg::*;
  import pl_lane_pkg::*;
#(
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned DATA_W  = $bits(pl_slot_entry_t),
    localparam int unsigned CHECK_W = pl_secded_pkg::check_width(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            init_done_q,
    input logic                            ram_write_enable,
    input logic           [    ADDR_W-1:0] ram_write_addr,
    input logic           [    CODE_W-1:0] ram_write_word,
    input logic                            inject_done,
    input logic                            write_corrected,
    input logic                            write_uncorrectable,
    input logic                            valid_s6_q,
    input logic                            repair_s6,
    input logic           [    ADDR_W-1:0] addr_s6,
    input pl_slot_entry_t                  slot_base_s6,
    input logic                            corrected_s6,
    input logic                            uncorrectable_s6,
    input logic           [SYNDROME_W-1:0] syndrome_s6,
    input logic                            valid_s7_q,
    input logic                            repair_s7,
    input logic                            uncorrectable_s7
);

  logic           [ CODE_W-1:0] shadow_q              [DEPTH];
  logic           [ CODE_W-1:0] stored_s6;
  pl_slot_entry_t               written_data;
  logic           [CHECK_W-1:0] written_syndrome;
  logic                         written_corrected;
  logic                         written_uncorrectable;
  pl_slot_entry_t               stored_data;
  logic           [CHECK_W-1:0] stored_syndrome;
  logic                         stored_corrected;
  logic                         stored_uncorrectable;

  // Decode every word as it is written
  pl_secded_model #(
      .DATA_W(DATA_W)
  ) u_written (
      .data         (ram_write_word[DATA_W-1:0]),
      .check        (ram_write_word[CODE_W-1:DATA_W]),
      .data_out     (written_data),
      .syndrome     (written_syndrome),
      .corrected    (written_corrected),
      .uncorrectable(written_uncorrectable)
  );

  // A write is a codeword unless it takes the injected flips
  assert property (@(posedge clk) disable iff (!rst_n) ram_write_enable && !inject_done |->
      written_syndrome == '0)
  else $error("pl_exposure_ecc_checker: slot RAM write is not a codeword");

  assert property (@(posedge clk) disable iff (!rst_n) ram_write_enable |->
      written_corrected == write_corrected && written_uncorrectable == write_uncorrectable)
  else $error("pl_exposure_ecc_checker: status passed on differs from the word written");

  assert property (@(posedge clk) disable iff (!rst_n) inject_done |->
      init_done_q && ram_write_enable)
  else $error("pl_exposure_ecc_checker: injection outside an operation's write");

  // A word met uncorrectable is never written
  assert property (@(posedge clk) disable iff (!rst_n) init_done_q && valid_s7_q &&
      uncorrectable_s7 && !repair_s7 |-> !ram_write_enable)
  else $error("pl_exposure_ecc_checker: wrote a word met uncorrectable");

  // Keep a shadow of the stored codewords
  always_ff @(posedge clk) begin
    if (ram_write_enable) begin
      shadow_q[ram_write_addr] <= ram_write_word;
    end
  end

  // Read the shadow as it stands once the operation ahead has written
  assign stored_s6 = (ram_write_enable && ram_write_addr == addr_s6) ? ram_write_word :
      shadow_q[addr_s6];

  pl_secded_model #(
      .DATA_W(DATA_W)
  ) u_stored (
      .data         (stored_s6[DATA_W-1:0]),
      .check        (stored_s6[CODE_W-1:DATA_W]),
      .data_out     (stored_data),
      .syndrome     (stored_syndrome),
      .corrected    (stored_corrected),
      .uncorrectable(stored_uncorrectable)
  );

  // Status and copy at the decision match the serial order
  assert property (@(posedge clk) disable iff (!rst_n) valid_s6_q && !repair_s6 |->
      corrected_s6 == stored_corrected && uncorrectable_s6 == stored_uncorrectable)
  else $error("pl_exposure_ecc_checker: copy status differs from the stored word");

  assert property (@(posedge clk) disable iff (!rst_n) valid_s6_q && !repair_s6 &&
      !stored_uncorrectable |-> slot_base_s6 == stored_data)
  else $error("pl_exposure_ecc_checker: copy differs from the stored word");

  // The syndrome is the stored word's, or 0 for a word taken from a write in flight
  assert property (@(posedge clk) disable iff (!rst_n) valid_s6_q && !repair_s6 |->
      syndrome_s6 == '0 || syndrome_s6[CHECK_W-1:0] == stored_syndrome)
  else $error("pl_exposure_ecc_checker: syndrome differs from the stored word");

  assert property (@(posedge clk) disable iff (!rst_n) !corrected_s6 && !uncorrectable_s6 |->
      syndrome_s6 == '0)
  else $error("pl_exposure_ecc_checker: syndrome on a clean copy");

  // No status without a slot read
  assert property (@(posedge clk) disable iff (!rst_n) !valid_s6_q || repair_s6 |->
      !corrected_s6 && !uncorrectable_s6 && syndrome_s6 == '0)
  else $error("pl_exposure_ecc_checker: status without a slot read");

endmodule
