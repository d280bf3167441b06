// Self-match ladders

module pl_smp
  import pl_pkg::*;
  import pl_lane_pkg::*;
#(
    parameter int unsigned SYMBOL_DEPTH = NUM_SYMBOLS,
    parameter int unsigned SMP_LEVELS   = NUM_SMP_LEVELS
) (
    input  logic                              clk,
    input  logic                              rst_n,
    output logic                              smp_lane_init_done,
    input  logic                              lane_smp_read_s1,
    input  logic           [    SYMBOL_W-1:0] lane_smp_symbol_s1,
    input  logic                              lane_smp_check_s6,
    input  pl_smp_update_t                    lane_smp_update_s6,
    output logic                              smp_lane_cross_s6,
    output logic                              smp_lane_depth_s6,
    input  logic                              lane_smp_commit_s7,
    input  logic                              lane_smp_view_side_s7,
    input  logic                              lane_smp_view_counts_s7,
    output logic           [TABLE_DATA_W-1:0] smp_lane_view_s7
);

  localparam int unsigned SYMBOL_ADDR_W = (SYMBOL_DEPTH > 1) ? $clog2(SYMBOL_DEPTH) : 1;
  localparam logic [SYMBOL_ADDR_W-1:0] LAST_SYMBOL = SYMBOL_ADDR_W'(SYMBOL_DEPTH - 1);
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

  logic                     init_done_q;
  logic [SYMBOL_ADDR_W-1:0] init_index_q;

  // Clear one symbol of both sides per cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_index_q <= '0;
      init_done_q  <= 1'b0;
    end else if (!init_done_q) begin
      init_index_q <= init_index_q + 1'b1;
      init_done_q  <= init_index_q == LAST_SYMBOL;
    end
  end

  assign smp_lane_init_done = init_done_q;

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------

  logic           [         7:2] valid_q;
  logic           [SYMBOL_W-1:0] symbol_q    [2:7];
  pl_smp_update_t                update_s7_q;
  logic                          change_s7_q;
  logic                          write_s7;

  // Advance valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[6:2], lane_smp_read_s1};
    end
  end

  // Advance symbols
  always_ff @(posedge clk) begin
    if (lane_smp_read_s1) begin
      symbol_q[2] <= lane_smp_symbol_s1;
    end
  end

  for (genvar s = 3; s <= 7; s++) begin : g_symbol
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) begin
        symbol_q[s] <= symbol_q[s-1];
      end
    end
  end

  // Register the update of the operation leaving the decision stage
  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      update_s7_q <= lane_smp_update_s6;
      change_s7_q <= lane_smp_update_s6.insert || lane_smp_update_s6.remove_price ||
          lane_smp_update_s6.remove_new_price;
    end
  end

  // A commit that changes nothing is neither written nor forwarded
  assign write_s7 = valid_q[7] && lane_smp_commit_s7 && change_s7_q;

  // ---------------------------------------------------------------------------
  // Forwarding matches
  // ---------------------------------------------------------------------------

  // Compare symbols a cycle early, when the two operations sit one stage further up
  logic same_s7_s6_q;
  logic same_s7_s5_q;
  logic same_s8_s5_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      same_s7_s6_q <= 1'b0;
      same_s7_s5_q <= 1'b0;
      same_s8_s5_q <= 1'b0;
    end else begin
      same_s7_s6_q <= valid_q[6] && valid_q[5] && symbol_q[6] == symbol_q[5];
      same_s7_s5_q <= valid_q[6] && valid_q[4] && symbol_q[6] == symbol_q[4];
      same_s8_s5_q <= write_s7 && valid_q[4] && symbol_q[7] == symbol_q[4];
    end
  end

  // ---------------------------------------------------------------------------
  // S4 and S5: ladder RAMs
  // ---------------------------------------------------------------------------

  // The ladders are read in S4 rather than S1, so only S6 and S7 carry them.
  // Commits of the operation three ahead meet the read in the RAM and come from
  // the last written ladder instead.
  ladder_t                     buy_read_s5;
  ladder_t                     sell_read_s5;
  ladder_t                     buy_s5;
  ladder_t                     sell_s5;
  ladder_t                     written_s8_q;
  logic                        written_side_s8_q;
  ladder_t                     result_s7;

  logic                        buy_write;
  logic                        sell_write;
  logic    [SYMBOL_ADDR_W-1:0] write_addr;
  ladder_t                     write_data;

  pl_ram_1r1w #(
      .WIDTH($bits(ladder_t)),
      .DEPTH(SYMBOL_DEPTH)
  ) u_buy_ram (
      .clk         (clk),
      .read_enable (valid_q[4]),
      .read_addr   (symbol_q[4][SYMBOL_ADDR_W-1:0]),
      .read_data   (buy_read_s5),
      .write_enable(buy_write),
      .write_addr  (write_addr),
      .write_data  (write_data)
  );

  pl_ram_1r1w #(
      .WIDTH($bits(ladder_t)),
      .DEPTH(SYMBOL_DEPTH)
  ) u_sell_ram (
      .clk         (clk),
      .read_enable (valid_q[4]),
      .read_addr   (symbol_q[4][SYMBOL_ADDR_W-1:0]),
      .read_data   (sell_read_s5),
      .write_enable(sell_write),
      .write_addr  (write_addr),
      .write_data  (write_data)
  );

  // Write the committed side, or clear both during initialization
  always_comb begin
    if (!init_done_q) begin
      buy_write  = 1'b1;
      sell_write = 1'b1;
      write_addr = init_index_q;
      write_data = '0;
    end else begin
      buy_write  = write_s7 && update_s7_q.side == SIDE_BUY;
      sell_write = write_s7 && update_s7_q.side == SIDE_SELL;
      write_addr = symbol_q[7][SYMBOL_ADDR_W-1:0];
      write_data = result_s7;
    end
  end

  always_ff @(posedge clk) begin
    if (write_s7) begin
      written_s8_q      <= result_s7;
      written_side_s8_q <= update_s7_q.side;
    end
  end

  // Take the side written last cycle in place of the RAM data
  assign buy_s5  = (same_s8_s5_q && written_side_s8_q == SIDE_BUY) ? written_s8_q : buy_read_s5;
  assign sell_s5 = (same_s8_s5_q && written_side_s8_q == SIDE_SELL) ? written_s8_q : sell_read_s5;

  // ---------------------------------------------------------------------------
  // S6: check against the operation ahead
  // ---------------------------------------------------------------------------

  ladder_t buy_s6_q;
  ladder_t sell_s6_q;
  logic    forward_s5;
  logic    forward_s6;

  // The operation two ahead commits in S7 while this one enters S6
  assign forward_s5 = write_s7 && same_s7_s5_q;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      buy_s6_q  <= (forward_s5 && update_s7_q.side == SIDE_BUY) ? result_s7 : buy_s5;
      sell_s6_q <= (forward_s5 && update_s7_q.side == SIDE_SELL) ? result_s7 : sell_s5;
    end
  end

  // The operation one ahead commits in S7 while this one decides
  assign forward_s6 = write_s7 && same_s7_s6_q;

  pl_smp_check #(
      .SMP_LEVELS(SMP_LEVELS),
      .COUNT_W   (SMP_COUNT_W)
  ) u_check (
      .buy_price   (buy_s6_q.price),
      .buy_count   (buy_s6_q.count),
      .sell_price  (sell_s6_q.price),
      .sell_count  (sell_s6_q.count),
      .ahead_apply (forward_s6),
      .ahead_update(update_s7_q),
      .check       (lane_smp_check_s6),
      .update      (lane_smp_update_s6),
      .smp_cross   (smp_lane_cross_s6),
      .smp_depth   (smp_lane_depth_s6)
  );

  // ---------------------------------------------------------------------------
  // S7: commit and readback
  // ---------------------------------------------------------------------------

  // S7 keeps the side of its own update apart from the other, so the update
  // starts from a register without a side select in front of it
  ladder_t own_s6;
  ladder_t other_s6;
  ladder_t own_s7_q;
  ladder_t other_s7_q;
  ladder_t view_s7;
  logic    same_side_s6;

  assign own_s6 = lane_smp_update_s6.side == SIDE_SELL ? sell_s6_q : buy_s6_q;
  assign other_s6 = lane_smp_update_s6.side == SIDE_SELL ? buy_s6_q : sell_s6_q;
  assign same_side_s6 = update_s7_q.side == lane_smp_update_s6.side;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      own_s7_q   <= (forward_s6 && same_side_s6) ? result_s7 : own_s6;
      other_s7_q <= (forward_s6 && !same_side_s6) ? result_s7 : other_s6;
    end
  end

  pl_smp_update #(
      .SMP_LEVELS(SMP_LEVELS),
      .COUNT_W   (SMP_COUNT_W)
  ) u_update (
      .ladder_price (own_s7_q.price),
      .ladder_count (own_s7_q.count),
      .update       (update_s7_q),
      .updated_price(result_s7.price),
      .updated_count(result_s7.count)
  );

  // Lay out the viewed side a level per word
  assign view_s7 = (lane_smp_view_side_s7 == update_s7_q.side) ? own_s7_q : other_s7_q;

  for (genvar w = 0; w < VIEW_WORDS; w++) begin : g_view
    if (w < SMP_LEVELS) begin : g_level
      assign smp_lane_view_s7[w*VIEW_WORD_W+:VIEW_WORD_W] = lane_smp_view_counts_s7 ?
          VIEW_WORD_W'(view_s7.count[w]) : view_s7.price[w];
    end else begin : g_unused
      assign smp_lane_view_s7[w*VIEW_WORD_W+:VIEW_WORD_W] = '0;
    end
  end

endmodule
