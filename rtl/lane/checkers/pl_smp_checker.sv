// Self-match ladder checker

module pl_smp_checker
  import pl_pkg::*;
  import pl_lane_pkg::*;
#(
    parameter int unsigned SMP_LEVELS = NUM_SMP_LEVELS,
    parameter int unsigned COUNT_W = SMP_COUNT_W,
    // One side of one symbol, laid out as the unit stores it
    parameter type ladder_t = struct packed {
      logic [SMP_LEVELS-1:0][PRICE_W-1:0] price;
      logic [SMP_LEVELS-1:0][COUNT_W-1:0] count;
    }
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          init_done_q,
    input logic           [NUM_LANES-1:0]                lane_smp_read_s1,
    input logic           [NUM_LANES-1:0][ SYMBOL_W-1:0] lane_smp_symbol_s2,
    input logic           [NUM_LANES-1:0][          7:2] valid,
    input logic           [NUM_LANES-1:0][ SYMBOL_W-1:0] symbol_s7,
    input logic           [NUM_LANES-1:0]                lane_smp_check_s6,
    input pl_smp_update_t [NUM_LANES-1:0]                lane_smp_update_s6,
    input logic           [NUM_LANES-1:0]                lane_smp_commit_s7,
    input logic           [NUM_LANES-1:0][NUM_LANES-1:0] same_s7_s6,
    input logic           [NUM_LANES-1:0][NUM_LANES-1:0] same_s7_s5,
    input logic           [NUM_LANES-1:0][NUM_LANES-1:0] same_s8_s5,
    input ladder_t        [NUM_LANES-1:0]                buy_s6,
    input ladder_t        [NUM_LANES-1:0]                sell_s6,
    input logic           [NUM_LANES-1:0]                write_s7,
    input pl_smp_update_t [NUM_LANES-1:0]                update_s7,
    input ladder_t        [NUM_LANES-1:0]                own_s7,
    input ladder_t        [NUM_LANES-1:0]                result_s7
);

  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // Taken levels form a block from level 0
  function automatic logic contiguous(logic [SMP_LEVELS-1:0][COUNT_W-1:0] count);
    logic result;
    result = 1'b1;
    for (int unsigned i = 1; i < SMP_LEVELS; i++) begin
      if (count[i] != '0 && count[i-1] == '0) begin
        result = 1'b0;
      end
    end
    return result;
  endfunction

  // Buy prices fall and sell prices rise from level 0
  function automatic logic ordered(logic [SMP_LEVELS-1:0][PRICE_W-1:0] price,
                                   logic [SMP_LEVELS-1:0][COUNT_W-1:0] count, logic side);
    logic result;
    result = 1'b1;
    for (int unsigned i = 1; i < SMP_LEVELS; i++) begin
      if (count[i] != '0 && count[i-1] != '0) begin
        if (side == SIDE_BUY ? price[i] >= price[i-1] : price[i] <= price[i-1]) begin
          result = 1'b0;
        end
      end
    end
    return result;
  endfunction

  // A free level holds price 0
  function automatic logic free_clear(logic [SMP_LEVELS-1:0][PRICE_W-1:0] price,
                                      logic [SMP_LEVELS-1:0][COUNT_W-1:0] count);
    logic result;
    result = 1'b1;
    for (int unsigned i = 0; i < SMP_LEVELS; i++) begin
      if (count[i] == '0 && price[i] != '0) begin
        result = 1'b0;
      end
    end
    return result;
  endfunction

  // Level holding a price, as a one-hot vector
  function automatic logic [SMP_LEVELS-1:0] level_of(logic [SMP_LEVELS-1:0][PRICE_W-1:0] price,
                                                     logic [SMP_LEVELS-1:0][COUNT_W-1:0] count,
                                                     logic [PRICE_W-1:0] target);
    logic [SMP_LEVELS-1:0] result;
    for (int unsigned i = 0; i < SMP_LEVELS; i++) begin
      result[i] = count[i] != '0 && price[i] == target;
    end
    return result;
  endfunction

  localparam int unsigned BANK_SELECT_W = 2;

  // Bank rule: two reads of one cycle, and so its two writes, use different banks. The
  // symbols arrive a cycle after the reads, so the rule is checked on them in S2.
  assert property (@(posedge clk) disable iff (!rst_n) valid[0][2] && valid[1][2] |->
      lane_smp_symbol_s2[0][BANK_SELECT_W-1:0] != lane_smp_symbol_s2[1][BANK_SELECT_W-1:0])
  else $error("pl_smp_checker: two ladder reads of one cycle in one bank");

  assert property (@(posedge clk) disable iff (!rst_n) &write_s7 |->
      symbol_s7[0][BANK_SELECT_W-1:0] != symbol_s7[1][BANK_SELECT_W-1:0])
  else $error("pl_smp_checker: two ladder writes of one cycle in one bank");

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic [SMP_LEVELS-1:0] insert_level;
    logic [SMP_LEVELS-1:0] price_level;
    logic [SMP_LEVELS-1:0] new_price_level;
    logic                  insert_at_max;
    logic                  read_contiguous_s6;
    logic                  buy_ordered_s6;
    logic                  sell_ordered_s6;
    logic                  read_ordered_s6;
    logic                  buy_clear_s6;
    logic                  sell_clear_s6;
    logic                  read_clear_s6;
    logic                  written_contiguous_s7;
    logic                  written_ordered_s7;
    logic                  written_clear_s7;
    logic                  removal_s7;
    logic                  change_s6;
    logic                  change_s7_q;

    assign read_contiguous_s6 = contiguous(buy_s6[lane].count) && contiguous(sell_s6[lane].count);
    assign buy_ordered_s6 = ordered(buy_s6[lane].price, buy_s6[lane].count, SIDE_BUY);
    assign sell_ordered_s6 = ordered(sell_s6[lane].price, sell_s6[lane].count, SIDE_SELL);
    assign read_ordered_s6 = buy_ordered_s6 && sell_ordered_s6;
    assign buy_clear_s6 = free_clear(buy_s6[lane].price, buy_s6[lane].count);
    assign sell_clear_s6 = free_clear(sell_s6[lane].price, sell_s6[lane].count);
    assign read_clear_s6 = buy_clear_s6 && sell_clear_s6;

    assign written_contiguous_s7 = contiguous(result_s7[lane].count);
    assign written_ordered_s7 = ordered(
        result_s7[lane].price, result_s7[lane].count, update_s7[lane].side
    );
    assign written_clear_s7 = free_clear(result_s7[lane].price, result_s7[lane].count);

    assign insert_level = level_of(
        own_s7[lane].price, own_s7[lane].count, update_s7[lane].insert_price
    );
    assign price_level = level_of(own_s7[lane].price, own_s7[lane].count, update_s7[lane].price);
    assign new_price_level = level_of(
        own_s7[lane].price, own_s7[lane].count, update_s7[lane].new_price
    );
    assign removal_s7 = update_s7[lane].remove_price || update_s7[lane].remove_new_price;

    always_comb begin
      insert_at_max = 1'b0;
      for (int unsigned i = 0; i < SMP_LEVELS; i++) begin
        if (insert_level[i] && own_s7[lane].count[i] == COUNT_MAX) begin
          insert_at_max = 1'b1;
        end
      end
    end

    // Follow every operation's change to S7, read or not
    assign change_s6 = lane_smp_update_s6[lane].insert || lane_smp_update_s6[lane].remove_price ||
        lane_smp_update_s6[lane].remove_new_price;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        change_s7_q <= 1'b0;
      end else begin
        change_s7_q <= change_s6;
      end
    end

    // No operation before the ladders are cleared
    assert property (@(posedge clk) disable iff (!rst_n) lane_smp_read_s1[lane] |-> init_done_q)
    else $error("pl_smp_checker: lane %0d ladder read during initialization", lane);

    // Only an operation that read the ladders checks or changes them
    assert property (@(posedge clk) disable iff (!rst_n) lane_smp_check_s6[lane] |-> valid[lane][6])
    else $error("pl_smp_checker: lane %0d check without a ladder read", lane);

    assert property (@(posedge clk) disable iff (!rst_n) lane_smp_commit_s7[lane] &&
        change_s7_q |-> valid[lane][7])
    else $error("pl_smp_checker: lane %0d ladder change without a ladder read", lane);

    // At most one source per forwarding distance
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(same_s7_s6[lane]))
    else $error("pl_smp_checker: lane %0d two sources one operation ahead", lane);

    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(same_s7_s5[lane]))
    else $error("pl_smp_checker: lane %0d two sources two operations ahead", lane);

    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(same_s8_s5[lane]))
    else $error("pl_smp_checker: lane %0d two sources three operations ahead", lane);

    // Ladders as read, with every earlier commit of both lanes applied
    assert property (@(posedge clk) disable iff (!rst_n) valid[lane][6] |-> read_contiguous_s6)
    else $error("pl_smp_checker: lane %0d taken levels not contiguous from level 0", lane);

    assert property (@(posedge clk) disable iff (!rst_n) valid[lane][6] |-> read_ordered_s6)
    else $error("pl_smp_checker: lane %0d levels out of price order", lane);

    assert property (@(posedge clk) disable iff (!rst_n) valid[lane][6] |-> read_clear_s6)
    else $error("pl_smp_checker: lane %0d free level with a price", lane);

    // Ladders as written
    assert property (@(posedge clk) disable iff (!rst_n) write_s7[lane] |-> written_contiguous_s7)
    else $error("pl_smp_checker: lane %0d written ladder with a gap", lane);

    assert property (@(posedge clk) disable iff (!rst_n) write_s7[lane] |-> written_ordered_s7)
    else $error("pl_smp_checker: lane %0d written ladder out of price order", lane);

    assert property (@(posedge clk) disable iff (!rst_n) write_s7[lane] |-> written_clear_s7)
    else $error("pl_smp_checker: lane %0d written ladder with a priced free level", lane);

    // Updates that the ladder can take
    assert property (@(posedge clk) disable iff (!rst_n) write_s7[lane] |->
        !(update_s7[lane].insert && removal_s7))
    else $error("pl_smp_checker: lane %0d insert and removal in one update", lane);

    assert property (@(posedge clk) disable iff (!rst_n) write_s7[lane] &&
        update_s7[lane].insert |-> !insert_at_max)
    else $error("pl_smp_checker: lane %0d insert onto a count at its maximum", lane);

    assert property (@(posedge clk) disable iff (!rst_n) write_s7[lane] &&
        update_s7[lane].insert && insert_level == '0 |-> own_s7[lane].count[SMP_LEVELS-1] == '0)
    else $error("pl_smp_checker: lane %0d new price inserted on a full side", lane);

    assert property (@(posedge clk) disable iff (!rst_n) write_s7[lane] &&
        update_s7[lane].remove_price |-> price_level != '0)
    else $error("pl_smp_checker: lane %0d price removed without a level", lane);

    assert property (@(posedge clk) disable iff (!rst_n) write_s7[lane] &&
        update_s7[lane].remove_new_price |-> new_price_level != '0)
    else $error("pl_smp_checker: lane %0d new price removed without a level", lane);

    assert property (@(posedge clk) disable iff (!rst_n) write_s7[lane] &&
        update_s7[lane].remove_price && update_s7[lane].remove_new_price |->
        update_s7[lane].price != update_s7[lane].new_price)
    else $error("pl_smp_checker: lane %0d one price removed twice", lane);
  end

endmodule
