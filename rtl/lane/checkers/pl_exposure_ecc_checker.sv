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
    input pl_slot_entry_t                  ram_write_data,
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

  typedef logic [DATA_W-1:0][CHECK_W-1:0] columns_t;

  // Decoded codeword
  typedef struct packed {
    pl_slot_entry_t     data;
    logic [CHECK_W-1:0] syndrome;
    logic               corrected;
    logic               uncorrectable;
  } decoded_t;

  logic     [CODE_W-1:0] shadow_q  [DEPTH];
  logic     [CODE_W-1:0] stored_s6;
  decoded_t              written;
  decoded_t              stored;

  // Gather the data columns of the code
  function automatic columns_t data_columns();
    columns_t columns;
    for (int unsigned index = 0; index < DATA_W; index++) begin
      columns[index] = CHECK_W'(pl_secded_pkg::column(DATA_W, index));
    end
    return columns;
  endfunction

  localparam columns_t COLUMNS = data_columns();

  // Decode a codeword here, because a decoder instance would sit under the codec's
  // own bound checker, and a bind cannot reach into a bound instance
  function automatic decoded_t decode(logic [CODE_W-1:0] word);
    decoded_t              result;
    logic     [DATA_W-1:0] data;
    logic                  matched;
    data = word[DATA_W-1:0];
    result.syndrome = word[CODE_W-1:DATA_W];
    for (int i = 0; i < int'(DATA_W); i++) begin
      if (data[i]) result.syndrome = result.syndrome ^ COLUMNS[i];
    end
    matched = $countones(result.syndrome) == 1;
    for (int i = 0; i < int'(DATA_W); i++) begin
      if (result.syndrome == COLUMNS[i]) begin
        data[i] = !data[i];
        matched = 1'b1;
      end
    end
    result.data = data;
    result.corrected = matched;
    result.uncorrectable = result.syndrome != '0 && !matched;
    return result;
  endfunction

  // Decode every word as it is written
  assign written = decode(ram_write_word);

  // A write is a codeword unless it takes the injected flips
  assert property (@(posedge clk) disable iff (!rst_n) ram_write_enable && !inject_done |->
      written.syndrome == '0)
  else $error("pl_exposure_ecc_checker: slot RAM write is not a codeword");

  assert property (@(posedge clk) disable iff (!rst_n) ram_write_enable |->
      written.corrected == write_corrected && written.uncorrectable == write_uncorrectable)
  else $error("pl_exposure_ecc_checker: status passed on differs from the word written");

  assert property (@(posedge clk) disable iff (!rst_n) ram_write_enable &&
      !written.uncorrectable |-> written.data == ram_write_data)
  else $error("pl_exposure_ecc_checker: slot RAM write does not decode to its data");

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
  assign stored = decode(stored_s6);

  // Status and copy at the decision match the serial order
  assert property (@(posedge clk) disable iff (!rst_n) valid_s6_q && !repair_s6 |->
      corrected_s6 == stored.corrected && uncorrectable_s6 == stored.uncorrectable)
  else $error("pl_exposure_ecc_checker: copy status differs from the stored word");

  assert property (@(posedge clk) disable iff (!rst_n) valid_s6_q && !repair_s6 &&
      !stored.uncorrectable |-> slot_base_s6 == stored.data)
  else $error("pl_exposure_ecc_checker: copy differs from the stored word");

  // The syndrome is the stored word's, or 0 for a word taken from a write in flight
  assert property (@(posedge clk) disable iff (!rst_n) valid_s6_q && !repair_s6 |->
      syndrome_s6 == '0 || syndrome_s6 == stored.syndrome)
  else $error("pl_exposure_ecc_checker: syndrome differs from the stored word");

  assert property (@(posedge clk) disable iff (!rst_n) !corrected_s6 && !uncorrectable_s6 |->
      syndrome_s6 == '0)
  else $error("pl_exposure_ecc_checker: syndrome on a clean copy");

  // No status without a slot read
  assert property (@(posedge clk) disable iff (!rst_n) !valid_s6_q || repair_s6 |->
      !corrected_s6 && !uncorrectable_s6 && syndrome_s6 == '0)
  else $error("pl_exposure_ecc_checker: status without a slot read");

endmodule
