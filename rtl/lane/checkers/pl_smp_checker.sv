// Self-match ladder checker

module pl_smp_checker
  import pl_pkg::*;
  import pl_lane_pkg::*;
#(
    parameter int unsigned SMP_LEVELS = NUM_SMP_LEVELS,
    parameter int unsigned COUNT_W    = SMP_COUNT_W
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         init_done_q,
    input logic                                         lane_smp_read_s1,
    input logic                                         valid_s6,
    input logic           [SMP_LEVELS-1:0][PRICE_W-1:0] buy_price_s6,
    input logic           [SMP_LEVELS-1:0][COUNT_W-1:0] buy_count_s6,
    input logic           [SMP_LEVELS-1:0][PRICE_W-1:0] sell_price_s6,
    input logic           [SMP_LEVELS-1:0][COUNT_W-1:0] sell_count_s6,
    input logic                                         write_s7,
    input pl_smp_update_t                               update_s7,
    input logic           [SMP_LEVELS-1:0][PRICE_W-1:0] own_price_s7,
    input logic           [SMP_LEVELS-1:0][COUNT_W-1:0] own_count_s7,
    input logic           [SMP_LEVELS-1:0][PRICE_W-1:0] result_price_s7,
    input logic           [SMP_LEVELS-1:0][COUNT_W-1:0] result_count_s7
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

  assign read_contiguous_s6 = contiguous(buy_count_s6) && contiguous(sell_count_s6);
  assign buy_ordered_s6 = ordered(buy_price_s6, buy_count_s6, SIDE_BUY);
  assign sell_ordered_s6 = ordered(sell_price_s6, sell_count_s6, SIDE_SELL);
  assign read_ordered_s6 = buy_ordered_s6 && sell_ordered_s6;
  assign buy_clear_s6 = free_clear(buy_price_s6, buy_count_s6);
  assign sell_clear_s6 = free_clear(sell_price_s6, sell_count_s6);
  assign read_clear_s6 = buy_clear_s6 && sell_clear_s6;

  assign written_contiguous_s7 = contiguous(result_count_s7);
  assign written_ordered_s7 = ordered(result_price_s7, result_count_s7, update_s7.side);
  assign written_clear_s7 = free_clear(result_price_s7, result_count_s7);

  assign insert_level = level_of(own_price_s7, own_count_s7, update_s7.insert_price);
  assign price_level = level_of(own_price_s7, own_count_s7, update_s7.price);
  assign new_price_level = level_of(own_price_s7, own_count_s7, update_s7.new_price);
  assign removal_s7 = update_s7.remove_price || update_s7.remove_new_price;

  always_comb begin
    insert_at_max = 1'b0;
    for (int unsigned i = 0; i < SMP_LEVELS; i++) begin
      if (insert_level[i] && own_count_s7[i] == COUNT_MAX) begin
        insert_at_max = 1'b1;
      end
    end
  end

  // No operation before the ladders are cleared
  assert property (@(posedge clk) disable iff (!rst_n) lane_smp_read_s1 |-> init_done_q)
  else $error("pl_smp_checker: ladder read during initialization");

  // Ladders as read, with every earlier commit applied
  assert property (@(posedge clk) disable iff (!rst_n) valid_s6 |-> read_contiguous_s6)
  else $error("pl_smp_checker: taken levels not contiguous from level 0");

  assert property (@(posedge clk) disable iff (!rst_n) valid_s6 |-> read_ordered_s6)
  else $error("pl_smp_checker: levels out of price order");

  assert property (@(posedge clk) disable iff (!rst_n) valid_s6 |-> read_clear_s6)
  else $error("pl_smp_checker: free level with a price");

  // Ladders as written
  assert property (@(posedge clk) disable iff (!rst_n) write_s7 |-> written_contiguous_s7)
  else $error("pl_smp_checker: written ladder with a gap");

  assert property (@(posedge clk) disable iff (!rst_n) write_s7 |-> written_ordered_s7)
  else $error("pl_smp_checker: written ladder out of price order");

  assert property (@(posedge clk) disable iff (!rst_n) write_s7 |-> written_clear_s7)
  else $error("pl_smp_checker: written ladder with a priced free level");

  // Updates that the ladder can take
  assert property (@(posedge clk) disable iff (!rst_n) write_s7 |->
      !(update_s7.insert && removal_s7))
  else $error("pl_smp_checker: insert and removal in one update");

  assert property (@(posedge clk) disable iff (!rst_n) write_s7 && update_s7.insert |->
      !insert_at_max)
  else $error("pl_smp_checker: insert onto a count at its maximum");

  assert property (@(posedge clk) disable iff (!rst_n) write_s7 && update_s7.insert &&
      insert_level == '0 |-> own_count_s7[SMP_LEVELS-1] == '0)
  else $error("pl_smp_checker: new price inserted on a full side");

  assert property (@(posedge clk) disable iff (!rst_n) write_s7 && update_s7.remove_price |->
      price_level != '0)
  else $error("pl_smp_checker: price removed without a level");

  assert property (@(posedge clk) disable iff (!rst_n) write_s7 && update_s7.remove_new_price |->
      new_price_level != '0)
  else $error("pl_smp_checker: new price removed without a level");

  assert property (@(posedge clk) disable iff (!rst_n) write_s7 && update_s7.remove_price &&
      update_s7.remove_new_price |-> update_s7.price != update_s7.new_price)
  else $error("pl_smp_checker: one price removed twice");

endmodule
