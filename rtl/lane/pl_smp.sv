// Self-match ladders

module pl_smp
  import pl_pkg::*;
  import pl_lane_pkg::*;
#(
    parameter int unsigned SYMBOL_DEPTH = NUM_SYMBOLS,
    parameter int unsigned SMP_LEVELS   = NUM_SMP_LEVELS
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    output logic                                             smp_lane_init_done,
    input  logic           [NUM_LANES-1:0]                   lane_smp_read_s1,
    input  logic           [NUM_LANES-1:0][    SYMBOL_W-1:0] lane_smp_symbol_s2,
    input  logic           [NUM_LANES-1:0]                   lane_smp_check_s6,
    input  pl_smp_update_t [NUM_LANES-1:0]                   lane_smp_update_s6,
    output logic           [NUM_LANES-1:0]                   smp_lane_cross_s6,
    output logic           [NUM_LANES-1:0]                   smp_lane_depth_s6,
    input  logic           [NUM_LANES-1:0]                   lane_smp_commit_s7,
    input  logic           [NUM_LANES-1:0]                   lane_smp_view_side_s7,
    input  logic           [NUM_LANES-1:0]                   lane_smp_view_counts_s7,
    output logic           [NUM_LANES-1:0][TABLE_DATA_W-1:0] smp_lane_view_s7
);

  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_SELECT_W = 2;
  localparam int unsigned BANK_DEPTH = SYMBOL_DEPTH / BANKS;
  localparam int unsigned BANK_ADDR_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam logic [BANK_ADDR_W-1:0] LAST_WORD = BANK_ADDR_W'(BANK_DEPTH - 1);
  localparam int unsigned VIEW_WORD_W = 32;
  localparam int unsigned VIEW_WORDS = TABLE_DATA_W / VIEW_WORD_W;

  // One side of one symbol, level i at index i
  typedef struct packed {
    logic [SMP_LEVELS-1:0][PRICE_W-1:0]     price;
    logic [SMP_LEVELS-1:0][SMP_COUNT_W-1:0] count;
  } ladder_t;

  // ---------------------------------------------------------------------------
  // Initialization pass
  // ---------------------------------------------------------------------------

  logic                   init_done_q;
  logic [BANK_ADDR_W-1:0] init_index_q;

  // Clear one word of every bank per cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_index_q <= '0;
      init_done_q  <= 1'b0;
    end else if (!init_done_q) begin
      init_index_q <= init_index_q + 1'b1;
      init_done_q  <= init_index_q == LAST_WORD;
    end
  end

  assign smp_lane_init_done = init_done_q;

  // ---------------------------------------------------------------------------
  // Stage registers of each lane
  // ---------------------------------------------------------------------------

  // Only operations that read the ladders are carried, so the valid bits also claim
  // the bank of their symbol in S4 and S7
  logic           [NUM_LANES-1:0][         7:2] valid_q;
  logic           [NUM_LANES-1:0][SYMBOL_W-1:0] symbol_q    [3:7];
  pl_smp_update_t [NUM_LANES-1:0]               update_s7_q;
  logic           [NUM_LANES-1:0]               change_s7_q;
  logic           [NUM_LANES-1:0]               write_s7;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_stage

    // Advance valid bits
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[lane] <= '0;
      end else begin
        valid_q[lane] <= {valid_q[lane][6:2], lane_smp_read_s1[lane]};
      end
    end

    // Advance symbols, which the lane sends a cycle after its read
    always_ff @(posedge clk) begin
      if (valid_q[lane][2]) begin
        symbol_q[3][lane] <= lane_smp_symbol_s2[lane];
      end
    end

    for (genvar s = 4; s <= 7; s++) begin : g_symbol
      always_ff @(posedge clk) begin
        if (valid_q[lane][s-1]) begin
          symbol_q[s][lane] <= symbol_q[s-1][lane];
        end
      end
    end

    // Register the update of the operation leaving the decision stage
    always_ff @(posedge clk) begin
      if (valid_q[lane][6]) begin
        update_s7_q[lane] <= lane_smp_update_s6[lane];
        change_s7_q[lane] <= lane_smp_update_s6[lane].insert ||
            lane_smp_update_s6[lane].remove_price || lane_smp_update_s6[lane].remove_new_price;
      end
    end

    // A commit that changes nothing is neither written nor forwarded
    assign write_s7[lane] = valid_q[lane][7] && lane_smp_commit_s7[lane] && change_s7_q[lane];
  end

  // ---------------------------------------------------------------------------
  // Forwarding matches
  // ---------------------------------------------------------------------------

  // Compare symbols a cycle early, when the two operations sit one stage further up.
  // Index [reader][writer]. Two reads of one cycle lie in different banks, so for a
  // reader at most one writer matches at each distance.
  logic [NUM_LANES-1:0][NUM_LANES-1:0] same_s7_s6_q;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] same_s7_s5_q;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] same_s8_s5_q;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] same_s6_s5;

  for (genvar reader = 0; reader < NUM_LANES; reader++) begin : g_match
    for (genvar writer = 0; writer < NUM_LANES; writer++) begin : g_writer
      assign same_s6_s5[reader][writer] = valid_q[writer][6] && valid_q[reader][5] &&
          symbol_q[6][writer] == symbol_q[5][reader];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          same_s7_s6_q[reader][writer] <= 1'b0;
          same_s7_s5_q[reader][writer] <= 1'b0;
          same_s8_s5_q[reader][writer] <= 1'b0;
        end else begin
          same_s7_s6_q[reader][writer] <= same_s6_s5[reader][writer];
          same_s7_s5_q[reader][writer] <= valid_q[writer][6] && valid_q[reader][4] &&
              symbol_q[6][writer] == symbol_q[4][reader];
          same_s8_s5_q[reader][writer] <= write_s7[writer] && valid_q[reader][4] &&
              symbol_q[7][writer] == symbol_q[4][reader];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // S4 and S5: ladder banks and crossbar
  // ---------------------------------------------------------------------------

  ladder_t [NUM_LANES-1:0]                    result_s7;
  ladder_t [NUM_LANES-1:0]                    written_s8_q;
  logic    [NUM_LANES-1:0]                    written_side_s8_q;

  ladder_t [          1:0][        BANKS-1:0] bank_read_s5;
  logic    [    BANKS-1:0]                    bank_read;
  logic    [    BANKS-1:0][  BANK_ADDR_W-1:0] bank_read_addr;
  logic    [          1:0][        BANKS-1:0] bank_write;
  logic    [    BANKS-1:0][  BANK_ADDR_W-1:0] bank_write_addr;
  ladder_t [    BANKS-1:0]                    bank_write_data;

  logic    [NUM_LANES-1:0][BANK_SELECT_W-1:0] read_bank_s4;
  logic    [NUM_LANES-1:0][  BANK_ADDR_W-1:0] read_word_s4;
  logic    [NUM_LANES-1:0][BANK_SELECT_W-1:0] write_bank_s7;
  logic    [NUM_LANES-1:0][  BANK_ADDR_W-1:0] write_word_s7;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_address
    assign read_bank_s4[lane]  = symbol_q[4][lane][BANK_SELECT_W-1:0];
    assign read_word_s4[lane]  = symbol_q[4][lane][BANK_SELECT_W+:BANK_ADDR_W];
    assign write_bank_s7[lane] = symbol_q[7][lane][BANK_SELECT_W-1:0];
    assign write_word_s7[lane] = symbol_q[7][lane][BANK_SELECT_W+:BANK_ADDR_W];
  end

  // Route each lane's S4 read to the bank of its symbol
  always_comb begin
    bank_read = '0;
    bank_read_addr = '0;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      if (valid_q[lane][4]) begin
        bank_read[read_bank_s4[lane]] = 1'b1;
        bank_read_addr[read_bank_s4[lane]] = read_word_s4[lane];
      end
    end
  end

  // Route each lane's S7 write to its side and bank, or clear every word during initialization
  always_comb begin
    bank_write = '0;
    bank_write_addr = '0;
    bank_write_data = '0;
    if (!init_done_q) begin
      bank_write = '1;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        bank_write_addr[bank] = init_index_q;
      end
    end else begin
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        if (write_s7[lane]) begin
          bank_write[update_s7_q[lane].side][write_bank_s7[lane]] = 1'b1;
          bank_write_addr[write_bank_s7[lane]] = write_word_s7[lane];
          bank_write_data[write_bank_s7[lane]] = result_s7[lane];
        end
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    pl_ram_1r1w #(
        .WIDTH($bits(ladder_t)),
        .DEPTH(BANK_DEPTH)
    ) u_buy_ram (
        .clk         (clk),
        .read_enable (bank_read[bank]),
        .read_addr   (bank_read_addr[bank]),
        .read_data   (bank_read_s5[SIDE_BUY][bank]),
        .write_enable(bank_write[SIDE_BUY][bank]),
        .write_addr  (bank_write_addr[bank]),
        .write_data  (bank_write_data[bank])
    );

    pl_ram_1r1w #(
        .WIDTH($bits(ladder_t)),
        .DEPTH(BANK_DEPTH)
    ) u_sell_ram (
        .clk         (clk),
        .read_enable (bank_read[bank]),
        .read_addr   (bank_read_addr[bank]),
        .read_data   (bank_read_s5[SIDE_SELL][bank]),
        .write_enable(bank_write[SIDE_SELL][bank]),
        .write_addr  (bank_write_addr[bank]),
        .write_data  (bank_write_data[bank])
    );
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_written
    always_ff @(posedge clk) begin
      if (write_s7[lane]) begin
        written_s8_q[lane]      <= result_s7[lane];
        written_side_s8_q[lane] <= update_s7_q[lane].side;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-lane ladder pipeline
  // ---------------------------------------------------------------------------

  ladder_t        [NUM_LANES-1:0] buy_s6_q;
  ladder_t        [NUM_LANES-1:0] sell_s6_q;
  ladder_t        [NUM_LANES-1:0] own_s7_q;
  ladder_t        [NUM_LANES-1:0] other_s7_q;
  pl_smp_update_t [NUM_LANES-1:0] ahead_s6_q;
  logic           [NUM_LANES-1:0] forward_s6;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    localparam int unsigned OTHER = NUM_LANES - 1 - lane;

    ladder_t                     buy_read_s5;
    ladder_t                     sell_read_s5;
    ladder_t                     buy_s5;
    ladder_t                     sell_s5;
    logic                        buy_written_s5;
    logic                        sell_written_s5;
    ladder_t                     written_s5;
    logic                        buy_forward_s5;
    logic                        sell_forward_s5;
    ladder_t                     forward_result_s5;
    logic    [    NUM_LANES-1:0] forward_s5;
    logic    [    NUM_LANES-1:0] ahead_s6;
    ladder_t                     ahead_result_s6;
    ladder_t                     own_s6;
    ladder_t                     other_s6;
    logic                        same_side_s6;
    ladder_t                     view_s7;
    logic    [BANK_SELECT_W-1:0] bank_s5;

    // Take the bank of this lane's symbol
    assign bank_s5 = symbol_q[5][lane][BANK_SELECT_W-1:0];
    assign buy_read_s5 = bank_read_s5[SIDE_BUY][bank_s5];
    assign sell_read_s5 = bank_read_s5[SIDE_SELL][bank_s5];

    // Take a side written last cycle by either lane in place of the RAM data
    always_comb begin
      buy_written_s5  = 1'b0;
      sell_written_s5 = 1'b0;
      written_s5      = written_s8_q[0];
      for (int unsigned writer = 0; writer < NUM_LANES; writer++) begin
        if (same_s8_s5_q[lane][writer]) begin
          buy_written_s5  = written_side_s8_q[writer] == SIDE_BUY;
          sell_written_s5 = written_side_s8_q[writer] == SIDE_SELL;
          written_s5      = written_s8_q[writer];
        end
      end
    end

    assign buy_s5  = buy_written_s5 ? written_s5 : buy_read_s5;
    assign sell_s5 = sell_written_s5 ? written_s5 : sell_read_s5;

    // The operation two ahead, in either lane, commits in S7 while this one enters S6
    always_comb begin
      buy_forward_s5    = 1'b0;
      sell_forward_s5   = 1'b0;
      forward_result_s5 = result_s7[0];
      for (int unsigned writer = 0; writer < NUM_LANES; writer++) begin
        forward_s5[writer] = write_s7[writer] && same_s7_s5_q[lane][writer];
        if (forward_s5[writer]) begin
          buy_forward_s5    = update_s7_q[writer].side == SIDE_BUY;
          sell_forward_s5   = update_s7_q[writer].side == SIDE_SELL;
          forward_result_s5 = result_s7[writer];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[lane][5]) begin
        buy_s6_q[lane]  <= buy_forward_s5 ? forward_result_s5 : buy_s5;
        sell_s6_q[lane] <= sell_forward_s5 ? forward_result_s5 : sell_s5;
      end
    end

    // Keep the update of the operation one ahead, from whichever lane holds its symbol
    always_ff @(posedge clk) begin
      if (valid_q[lane][5]) begin
        ahead_s6_q[lane] <= same_s6_s5[lane][OTHER] ? lane_smp_update_s6[OTHER] :
            lane_smp_update_s6[lane];
      end
    end

    // The operation one ahead commits in S7 while this one decides
    always_comb begin
      ahead_result_s6 = result_s7[0];
      for (int unsigned writer = 0; writer < NUM_LANES; writer++) begin
        ahead_s6[writer] = write_s7[writer] && same_s7_s6_q[lane][writer];
        if (ahead_s6[writer]) begin
          ahead_result_s6 = result_s7[writer];
        end
      end
    end

    assign forward_s6[lane] = |ahead_s6;

    pl_smp_check #(
        .SMP_LEVELS(SMP_LEVELS),
        .COUNT_W   (SMP_COUNT_W)
    ) u_check (
        .buy_price   (buy_s6_q[lane].price),
        .buy_count   (buy_s6_q[lane].count),
        .sell_price  (sell_s6_q[lane].price),
        .sell_count  (sell_s6_q[lane].count),
        .ahead_apply (forward_s6[lane]),
        .ahead_update(ahead_s6_q[lane]),
        .check       (lane_smp_check_s6[lane]),
        .update      (lane_smp_update_s6[lane]),
        .smp_cross   (smp_lane_cross_s6[lane]),
        .smp_depth   (smp_lane_depth_s6[lane])
    );

    // S7 keeps the side of its own update apart from the other, so the update
    // starts from a register without a side select in front of it
    assign own_s6 = lane_smp_update_s6[lane].side == SIDE_SELL ? sell_s6_q[lane] : buy_s6_q[lane];
    assign other_s6 = lane_smp_update_s6[lane].side == SIDE_SELL ? buy_s6_q[lane] : sell_s6_q[lane];
    assign same_side_s6 = ahead_s6_q[lane].side == lane_smp_update_s6[lane].side;

    always_ff @(posedge clk) begin
      if (valid_q[lane][6]) begin
        own_s7_q[lane]   <= (forward_s6[lane] && same_side_s6) ? ahead_result_s6 : own_s6;
        other_s7_q[lane] <= (forward_s6[lane] && !same_side_s6) ? ahead_result_s6 : other_s6;
      end
    end

    pl_smp_update #(
        .SMP_LEVELS(SMP_LEVELS),
        .COUNT_W   (SMP_COUNT_W)
    ) u_update (
        .ladder_price (own_s7_q[lane].price),
        .ladder_count (own_s7_q[lane].count),
        .update       (update_s7_q[lane]),
        .updated_price(result_s7[lane].price),
        .updated_count(result_s7[lane].count)
    );

    // Lay out the viewed side a level per word
    assign view_s7 = (lane_smp_view_side_s7[lane] == update_s7_q[lane].side) ? own_s7_q[lane] :
        other_s7_q[lane];

    for (genvar w = 0; w < VIEW_WORDS; w++) begin : g_view
      if (w < SMP_LEVELS) begin : g_level
        assign smp_lane_view_s7[lane][w*VIEW_WORD_W+:VIEW_WORD_W] =
            lane_smp_view_counts_s7[lane] ? VIEW_WORD_W'(view_s7.count[w]) : view_s7.price[w];
      end else begin : g_unused
        assign smp_lane_view_s7[lane][w*VIEW_WORD_W+:VIEW_WORD_W] = '0;
      end
    end
  end

endmodule
