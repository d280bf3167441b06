// Self-match ladder update

module pl_smp_update
  import pl_pkg::*;
  import pl_lane_pkg::*;
#(
    parameter int unsigned SMP_LEVELS = NUM_SMP_LEVELS,
    parameter int unsigned COUNT_W    = SMP_COUNT_W
) (
    input  logic           [SMP_LEVELS-1:0][PRICE_W-1:0] ladder_price,
    input  logic           [SMP_LEVELS-1:0][COUNT_W-1:0] ladder_count,
    input  pl_smp_update_t                               update,
    output logic           [SMP_LEVELS-1:0][PRICE_W-1:0] updated_price,
    output logic           [SMP_LEVELS-1:0][COUNT_W-1:0] updated_count
);

  logic [SMP_LEVELS-1:0]              taken;
  logic [SMP_LEVELS-1:0]              insert_equal;
  logic [SMP_LEVELS-1:0]              insert_behind;
  logic [SMP_LEVELS-1:0]              removed;
  logic [SMP_LEVELS-1:0]              closed;
  logic                               insert_found;

  // Levels left by the removal, two zero levels past the end for the close-up
  logic [SMP_LEVELS+1:0][PRICE_W-1:0] kept_price;
  logic [SMP_LEVELS+1:0][COUNT_W-1:0] kept_count;

  logic [SMP_LEVELS-1:0][PRICE_W-1:0] insert_price;
  logic [SMP_LEVELS-1:0][COUNT_W-1:0] insert_count;
  logic [SMP_LEVELS-1:0][PRICE_W-1:0] removal_price;
  logic [SMP_LEVELS-1:0][COUNT_W-1:0] removal_count;

  // Compare every level with the update prices in parallel
  for (genvar i = 0; i < SMP_LEVELS; i++) begin : g_compare
    logic ahead;
    logic removal_hit;

    assign taken[i] = ladder_count[i] != '0;
    assign insert_equal[i] = taken[i] && ladder_price[i] == update.insert_price;
    assign ahead = update.side ? ladder_price[i] < update.insert_price :
        ladder_price[i] > update.insert_price;
    assign insert_behind[i] = !(taken[i] && ahead);

    assign removal_hit = (update.remove_price && ladder_price[i] == update.price) ||
        (update.remove_new_price && ladder_price[i] == update.new_price);
    assign removed[i] = taken[i] && removal_hit;
    assign closed[i] = removed[i] && ladder_count[i] == COUNT_W'(1);

    assign kept_price[i] = ladder_price[i];
    assign kept_count[i] = removed[i] ? ladder_count[i] - 1'b1 : ladder_count[i];
  end

  assign insert_found = |insert_equal;
  assign kept_price[SMP_LEVELS+1:SMP_LEVELS] = '0;
  assign kept_count[SMP_LEVELS+1:SMP_LEVELS] = '0;

  // Insert: add to an equal level, or open a level and move the later ones down
  for (genvar i = 0; i < SMP_LEVELS; i++) begin : g_insert
    logic               opens;
    logic [PRICE_W-1:0] previous_price;
    logic [COUNT_W-1:0] previous_count;

    // Open the new level at the first level behind the insert price
    if (i == 0) begin : g_first
      assign opens = 1'b1;
      assign previous_price = '0;
      assign previous_count = '0;
    end else begin : g_later
      assign opens = !insert_behind[i-1];
      assign previous_price = ladder_price[i-1];
      assign previous_count = ladder_count[i-1];
    end

    always_comb begin
      insert_price[i] = ladder_price[i];
      insert_count[i] = ladder_count[i];
      if (insert_found) begin
        if (insert_equal[i]) begin
          insert_count[i] = ladder_count[i] + 1'b1;
        end
      end else if (insert_behind[i]) begin
        if (opens) begin
          insert_price[i] = update.insert_price;
          insert_count[i] = COUNT_W'(1);
        end else begin
          insert_price[i] = previous_price;
          insert_count[i] = previous_count;
        end
      end
    end
  end

  // Removal: lower the counts and close up over at most two emptied levels
  for (genvar i = 0; i < SMP_LEVELS; i++) begin : g_removal
    logic [1:0] closed_through;
    logic       next_closed;

    // At most two levels close, because the two removed prices differ
    assign closed_through = 2'($countones(closed[i:0]));

    if (i + 1 < SMP_LEVELS) begin : g_next
      assign next_closed = closed[i+1];
    end else begin : g_last
      assign next_closed = 1'b0;
    end

    always_comb begin
      if (closed_through == 2'd0) begin
        removal_price[i] = kept_price[i];
        removal_count[i] = kept_count[i];
      end else if (closed_through == 2'd1 && !next_closed) begin
        removal_price[i] = kept_price[i+1];
        removal_count[i] = kept_count[i+1];
      end else begin
        removal_price[i] = kept_price[i+2];
        removal_count[i] = kept_count[i+2];
      end
    end
  end

  assign updated_price = update.insert ? insert_price : removal_price;
  assign updated_count = update.insert ? insert_count : removal_count;

endmodule
