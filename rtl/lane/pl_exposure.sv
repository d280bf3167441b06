// Exposure unit

module pl_exposure
  import pl_pkg::*;
  import pl_lane_pkg::*;
#(
    parameter  int unsigned LANE        = 0,
    parameter  int unsigned SLOT_DEPTH  = NUM_SLOTS,
    localparam int unsigned LANE_SLOTS  = SLOT_DEPTH / NUM_LANES,
    localparam int unsigned SLOT_ADDR_W = (LANE_SLOTS > 1) ? $clog2(LANE_SLOTS) : 1
) (
    input  logic                           clk,
    input  logic                           rst_n,
    output logic                           exp_lane_init_done,
    input  pl_inject_t                     lane_exp_inject,
    output logic                           exp_lane_inject_done,
    input  logic                           lane_exp_valid_s3,
    input  pl_exp_op_e                     lane_exp_op_s3,
    input  logic          [    SLOT_W-1:0] lane_exp_slot_s3,
    input  logic          [ ACCOUNT_W-1:0] lane_exp_account_s3,
    input  logic                           lane_exp_side_s3,
    input  logic          [  SYMBOL_W-1:0] lane_exp_symbol_s3,
    input  logic          [     QTY_W-1:0] lane_exp_held_qty_before_s3,
    input  logic          [     QTY_W-1:0] lane_exp_held_qty_after_s3,
    input  logic          [     QTY_W-1:0] lane_exp_fill_s3,
    input  logic          [          31:0] lane_exp_long_limit_s3,
    input  logic          [          31:0] lane_exp_short_limit_s3,
    input  logic          [          31:0] lane_exp_position_s3,
    input  logic                           lane_exp_repair_s3,
    input  logic          [     QTY_W-1:0] lane_exp_open_buy_s3,
    input  logic          [     QTY_W-1:0] lane_exp_open_sell_s3,
    output logic                           exp_lane_owner_ok_s6,
    output logic                           exp_lane_slot_ok_s6,
    output logic                           exp_lane_corrected_s6,
    output logic                           exp_lane_uncorrectable_s6,
    output logic          [SYNDROME_W-1:0] exp_lane_syndrome_s6,
    input  logic                           lane_exp_commit_s7,
    output pl_slot_view_t                  exp_lane_slot_s7
);

  localparam int unsigned DQ_W = QTY_W + 1;
  localparam logic [SLOT_ADDR_W-1:0] LAST_SLOT = SLOT_ADDR_W'(LANE_SLOTS - 1);

  // Request fields carried down the stages
  typedef struct packed {
    pl_exp_op_e           op;
    logic                 repair;
    logic [SLOT_W-1:0]    slot;
    logic [ACCOUNT_W-1:0] account;
    logic                 side;
    logic [SYMBOL_W-1:0]  symbol;
    logic [31:0]          long_limit;
    logic [31:0]          short_limit;
    logic [31:0]          position;
    logic [QTY_W-1:0]     open_buy;
    logic [QTY_W-1:0]     open_sell;
  } request_t;

  // Status carried with each slot copy
  typedef struct packed {
    logic                  corrected;
    logic                  uncorrectable;
    logic [SYNDROME_W-1:0] syndrome;
  } copy_status_t;

  // ---------------------------------------------------------------------------
  // Initialization pass
  // ---------------------------------------------------------------------------

  logic                   init_done_q;
  logic [SLOT_ADDR_W-1:0] init_index_q;

  // Clear one slot per cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_index_q <= '0;
      init_done_q  <= 1'b0;
    end else if (!init_done_q) begin
      init_index_q <= init_index_q + 1'b1;
      init_done_q  <= init_index_q == LAST_SLOT;
    end
  end

  assign exp_lane_init_done = init_done_q;

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------

  logic     valid_s4_q;
  logic     valid_s5_q;
  logic     valid_s6_q;
  logic     valid_s7_q;
  request_t request_s3;
  request_t request_s4_q;
  request_t request_s5_q;
  request_t request_s6_q;
  request_t request_s7_q;

  logic     commit_s7;
  logic     write_back_s7;
  logic     write_s7;

  assign request_s3 = '{
          op: lane_exp_op_s3,
          repair: lane_exp_repair_s3,
          slot: lane_exp_slot_s3,
          account: lane_exp_account_s3,
          side: lane_exp_side_s3,
          symbol: lane_exp_symbol_s3,
          long_limit: lane_exp_long_limit_s3,
          short_limit: lane_exp_short_limit_s3,
          position: lane_exp_position_s3,
          open_buy: lane_exp_open_buy_s3,
          open_sell: lane_exp_open_sell_s3
      };

  // Advance valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4_q <= 1'b0;
      valid_s5_q <= 1'b0;
      valid_s6_q <= 1'b0;
      valid_s7_q <= 1'b0;
    end else begin
      valid_s4_q <= lane_exp_valid_s3;
      valid_s5_q <= valid_s4_q;
      valid_s6_q <= valid_s5_q;
      valid_s7_q <= valid_s6_q;
    end
  end

  // Advance request fields
  always_ff @(posedge clk) begin
    if (lane_exp_valid_s3) begin
      request_s4_q <= request_s3;
    end
    if (valid_s4_q) begin
      request_s5_q <= request_s4_q;
    end
    if (valid_s5_q) begin
      request_s6_q <= request_s5_q;
    end
    if (valid_s6_q) begin
      request_s7_q <= request_s6_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Forwarding matches
  // ---------------------------------------------------------------------------

  // An operation in S7 resolves its result this cycle. The same slot further back
  // takes the word it writes in place of its own older copy. A word left alone is
  // not taken, because the RAM read behind it returns the same word, and returns
  // it with the raw bits and syndrome of an uncorrectable error.
  logic slot_hit_s7_for_s4;
  logic slot_hit_s8_for_s4;
  logic slot_hit_s7_for_s5;
  logic slot_hit_s6_for_s5;

  // Compare a cycle early, when the two operations sit one stage further up
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_hit_s7_for_s4 <= 1'b0;
      slot_hit_s8_for_s4 <= 1'b0;
      slot_hit_s7_for_s5 <= 1'b0;
    end else begin
      slot_hit_s7_for_s4 <= valid_s6_q && lane_exp_valid_s3 &&
          request_s6_q.slot == lane_exp_slot_s3;
      slot_hit_s8_for_s4 <= write_s7 && lane_exp_valid_s3 && request_s7_q.slot == lane_exp_slot_s3;
      slot_hit_s7_for_s5 <= valid_s6_q && valid_s4_q && request_s6_q.slot == request_s4_q.slot;
    end
  end

  assign slot_hit_s6_for_s5 = valid_s6_q && valid_s5_q && request_s6_q.slot == request_s5_q.slot;

  // ---------------------------------------------------------------------------
  // S3: slot read, quantity change
  // ---------------------------------------------------------------------------

  pl_slot_entry_t                   ram_read_data;
  copy_status_t                     ram_read_status;
  logic                             ram_write_enable;
  logic           [SLOT_ADDR_W-1:0] ram_write_addr;
  pl_slot_entry_t                   ram_write_data;
  logic                             ram_write_corrected;
  logic                             ram_write_uncorrectable;

  pl_slot_entry_t                   slot_after_s7;
  logic                             forward_s7_for_s4;
  logic                             forward_s7_for_s5;
  copy_status_t                     status_written_s7;
  pl_slot_entry_t                   slot_after_s8_q;
  copy_status_t                     status_after_s8_q;

  logic signed    [       DQ_W-1:0] dq_s3;
  logic signed    [       DQ_W-1:0] dq_s4_q;
  logic           [      QTY_W-1:0] fill_s4_q;
  logic signed    [    DELTA_W-1:0] fill_negated_s4_q;

  // Address the lane's half of the table by the slot without its lane bit
  function automatic logic [SLOT_ADDR_W-1:0] local_index(logic [SLOT_W-1:0] slot);
    return SLOT_ADDR_W'(slot >> 1);
  endfunction

  // A repair reads nothing
  pl_exposure_slot_ram #(
      .LANE (LANE),
      .DEPTH(LANE_SLOTS)
  ) u_slot_ram (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .exp_ram_read_enable        (lane_exp_valid_s3 && !lane_exp_repair_s3),
      .exp_ram_read_addr          (local_index(lane_exp_slot_s3)),
      .ram_exp_read_data          (ram_read_data),
      .ram_exp_read_corrected     (ram_read_status.corrected),
      .ram_exp_read_uncorrectable (ram_read_status.uncorrectable),
      .ram_exp_read_syndrome      (ram_read_status.syndrome),
      .exp_ram_next_valid         (valid_s6_q),
      .exp_ram_next_addr          (local_index(request_s6_q.slot)),
      .exp_ram_write_enable       (ram_write_enable),
      .exp_ram_write_addr         (ram_write_addr),
      .exp_ram_write_data         (ram_write_data),
      .exp_ram_inject             (lane_exp_inject),
      .ram_exp_inject_done        (exp_lane_inject_done),
      .ram_exp_write_corrected    (ram_write_corrected),
      .ram_exp_write_uncorrectable(ram_write_uncorrectable)
  );

  assign dq_s3 = $signed(
      {1'b0, lane_exp_held_qty_after_s3}
  ) - $signed(
      {1'b0, lane_exp_held_qty_before_s3}
  );

  always_ff @(posedge clk) begin
    if (lane_exp_valid_s3) begin
      dq_s4_q <= dq_s3;
      fill_s4_q <= lane_exp_fill_s3;
      fill_negated_s4_q <= -$signed(DELTA_W'({1'b0, lane_exp_fill_s3}));
    end
  end

  // ---------------------------------------------------------------------------
  // S4: slot forwarding, deltas
  // ---------------------------------------------------------------------------

  pl_slot_entry_t               slot_s4;
  copy_status_t                 status_s4;
  pl_slot_entry_t               slot_s5_q;
  copy_status_t                 status_s5_q;
  pl_slot_delta_t               delta_s4;
  pl_slot_delta_t               delta_s5_q;
  logic signed    [DELTA_W-1:0] fill_wide_s4;
  logic signed    [DELTA_W-1:0] room_taken_s4;
  logic signed    [DELTA_W-1:0] dq_wide_s4;
  logic signed    [ ROOM_W-1:0] long_base_s4;
  logic signed    [ ROOM_W-1:0] short_base_s4;
  logic signed    [ ROOM_W-1:0] long_base_s5_q;
  logic signed    [ ROOM_W-1:0] short_base_s5_q;
  logic signed    [ ROOM_W-1:0] position_wide_s4;
  logic signed    [ ROOM_W-1:0] long_limit_base_s4;
  logic signed    [ ROOM_W-1:0] long_cap_base_s4;
  logic signed    [ ROOM_W-1:0] short_limit_base_s4;
  logic signed    [ ROOM_W-1:0] short_cap_base_s4;
  logic                         dq_positive_s5_q;
  logic                         is_write_s4;

  // Take the newest copy of the slot: S7, then S8 (written in the read cycle), then
  // the corrected RAM word
  assign forward_s7_for_s4 = slot_hit_s7_for_s4 && write_s7;

  always_comb begin
    if (forward_s7_for_s4) begin
      slot_s4   = slot_after_s7;
      status_s4 = status_written_s7;
    end else if (slot_hit_s8_for_s4) begin
      slot_s4   = slot_after_s8_q;
      status_s4 = status_after_s8_q;
    end else begin
      slot_s4   = ram_read_data;
      status_s4 = ram_read_status;
    end
  end

  // Form the slot delta; table operations move nothing. A fill gives its amount
  // of room on the far side and takes it, with the rise in the held quantity, on
  // the order's side. The fill is negated in S3 so that one adder is left here.
  assign is_write_s4 = request_s4_q.op == EXP_WRITE;
  assign fill_wide_s4 = DELTA_W'({1'b0, fill_s4_q});
  assign dq_wide_s4 = DELTA_W'(dq_s4_q);
  assign room_taken_s4 = fill_negated_s4_q - dq_wide_s4;

  always_comb begin
    delta_s4 = '0;
    if (request_s4_q.op == EXP_CHECK || request_s4_q.op == EXP_APPLY) begin
      if (request_s4_q.side == SIDE_SELL) begin
        delta_s4.position   = fill_negated_s4_q;
        delta_s4.open_sell  = dq_wide_s4;
        delta_s4.long_room  = fill_wide_s4;
        delta_s4.short_room = room_taken_s4;
      end else begin
        delta_s4.position   = fill_wide_s4;
        delta_s4.open_buy   = dq_wide_s4;
        delta_s4.long_room  = room_taken_s4;
        delta_s4.short_room = fill_wide_s4;
      end
    end
  end

  // Bases of a table write's headroom: effective limit less or plus the new position
  assign position_wide_s4 = ROOM_W'($signed(request_s4_q.position));
  assign long_limit_base_s4 = $signed(ROOM_W'(request_s4_q.long_limit)) - position_wide_s4;
  assign long_cap_base_s4 = $signed(ROOM_W'(LONG_CAP_MAX)) - position_wide_s4;
  assign short_limit_base_s4 = $signed(ROOM_W'(request_s4_q.short_limit)) + position_wide_s4;
  assign short_cap_base_s4 = $signed(ROOM_W'(SHORT_CAP_MAX)) + position_wide_s4;

  // Saturate at the caps after the adders, which keeps the compare off the adder path
  assign long_base_s4 = (request_s4_q.long_limit > LONG_CAP_MAX) ? long_cap_base_s4 :
      long_limit_base_s4;
  assign short_base_s4 = (request_s4_q.short_limit > SHORT_CAP_MAX) ? short_cap_base_s4 :
      short_limit_base_s4;

  always_ff @(posedge clk) begin
    if (valid_s4_q) begin
      slot_s5_q        <= slot_s4;
      status_s5_q      <= status_s4;
      delta_s5_q       <= delta_s4;
      dq_positive_s5_q <= !dq_s4_q[DQ_W-1] && dq_s4_q != '0;
      long_base_s5_q   <= is_write_s4 ? long_base_s4 : '0;
      short_base_s5_q  <= is_write_s4 ? short_base_s4 : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // S5: candidates with and without the operation ahead
  // ---------------------------------------------------------------------------

  pl_slot_entry_t slot_s5;
  copy_status_t   status_s5;
  pl_slot_entry_t slot_ahead_s5;
  pl_slot_entry_t slot_alone_s5;
  pl_slot_entry_t slot_behind_s5;
  pl_slot_entry_t slot_alone_s6_q;
  pl_slot_entry_t slot_behind_s6_q;
  pl_slot_entry_t slot_base_s6_q;
  copy_status_t   status_base_s6_q;
  logic           owner_ok_s6_q;
  logic           dq_positive_s6_q;
  logic           slot_hit_ahead_s6_q;
  logic           slot_pass_alone_s6_q;
  logic           slot_pass_behind_s6_q;
  pl_slot_entry_t slot_candidate_s6;

  // Newest copy including the operation two ahead, now resolving in S7
  assign forward_s7_for_s5 = slot_hit_s7_for_s5 && write_s7;
  assign slot_s5 = forward_s7_for_s5 ? slot_after_s7 : slot_s5_q;
  assign status_s5 = forward_s7_for_s5 ? status_written_s7 : status_s5_q;

  // The operation one ahead, in S6, as it will stand if it commits
  assign slot_ahead_s5 = slot_candidate_s6;

  // Apply this operation's change to a slot copy. A repair takes the held
  // quantities from the request, not from the copy.
  function automatic pl_slot_entry_t apply_slot(pl_slot_entry_t base, pl_slot_delta_t delta,
                                                request_t request, logic [ROOM_W-1:0] long_base,
                                                logic [ROOM_W-1:0] short_base);
    pl_slot_entry_t result;
    result = base;
    if (request.op == EXP_WRITE) begin
      if (request.repair) begin
        result.view.open_buy  = request.open_buy;
        result.view.open_sell = request.open_sell;
      end
      result.view.long_limit = request.long_limit;
      result.view.short_limit = request.short_limit;
      result.view.position = request.position;
      result.view.account = request.account;
      result.view.symbol = request.symbol;
      result.long_room = long_base - ROOM_W'(result.view.open_buy);
      result.short_room = short_base - ROOM_W'(result.view.open_sell);
    end else begin
      result.view.position = base.view.position + delta.position[31:0];
      result.view.open_buy = base.view.open_buy + delta.open_buy[31:0];
      result.view.open_sell = base.view.open_sell + delta.open_sell[31:0];
      result.long_room = base.long_room + delta.long_room;
      result.short_room = base.short_room + delta.short_room;
    end
    return result;
  endfunction

  // Slot check passes while the headroom on the order's side stays non-negative
  function automatic logic room_left(pl_slot_entry_t entry, logic side);
    return side ? !entry.short_room[ROOM_W-1] : !entry.long_room[ROOM_W-1];
  endfunction

  assign slot_alone_s5 = apply_slot(
      slot_s5, delta_s5_q, request_s5_q, long_base_s5_q, short_base_s5_q
  );
  assign slot_behind_s5 = apply_slot(
      slot_ahead_s5, delta_s5_q, request_s5_q, long_base_s5_q, short_base_s5_q
  );

  // Give a repair a clean status and no operation ahead, because it ignores the copy
  always_ff @(posedge clk) begin
    if (valid_s5_q) begin
      slot_alone_s6_q <= slot_alone_s5;
      slot_behind_s6_q <= slot_behind_s5;
      slot_base_s6_q <= slot_s5;
      status_base_s6_q <= request_s5_q.repair ? '0 : status_s5;
      owner_ok_s6_q         <= slot_s5.view.account == request_s5_q.account &&
          slot_s5.view.symbol == request_s5_q.symbol;
      dq_positive_s6_q <= dq_positive_s5_q;
      slot_hit_ahead_s6_q <= slot_hit_s6_for_s5 && !request_s5_q.repair;
      slot_pass_alone_s6_q <= room_left(slot_alone_s5, request_s5_q.side);
      slot_pass_behind_s6_q <= room_left(slot_behind_s5, request_s5_q.side);
    end
  end

  // ---------------------------------------------------------------------------
  // S6: resolve against the operation ahead
  // ---------------------------------------------------------------------------

  logic           slot_after_ahead_s6;
  logic           write_ahead_s6;
  pl_slot_entry_t slot_base_s6;
  copy_status_t   status_s6;
  pl_slot_entry_t slot_candidate_s7_q;
  pl_slot_entry_t slot_base_s7_q;
  logic           corrected_s7_q;
  logic           uncorrectable_s7_q;

  // The operation ahead commits in S7 this cycle
  assign slot_after_ahead_s6 = slot_hit_ahead_s6_q && commit_s7;

  // Take the word and status of a write ahead, a write-back included. The candidate
  // built on this operation's own copy serves when the write does not commit.
  assign write_ahead_s6 = slot_hit_ahead_s6_q && write_s7;
  assign slot_candidate_s6 = slot_after_ahead_s6 ? slot_behind_s6_q : slot_alone_s6_q;
  assign slot_base_s6 = write_ahead_s6 ? slot_after_s7 : slot_base_s6_q;
  assign status_s6 = write_ahead_s6 ? status_written_s7 : status_base_s6_q;

  assign exp_lane_owner_ok_s6 = owner_ok_s6_q;
  assign exp_lane_slot_ok_s6 = !dq_positive_s6_q ||
      (slot_after_ahead_s6 ? slot_pass_behind_s6_q : slot_pass_alone_s6_q);
  assign exp_lane_corrected_s6 = valid_s6_q && status_s6.corrected;
  assign exp_lane_uncorrectable_s6 = valid_s6_q && status_s6.uncorrectable;
  assign exp_lane_syndrome_s6 = valid_s6_q ? status_s6.syndrome : '0;

  always_ff @(posedge clk) begin
    if (valid_s6_q) begin
      slot_candidate_s7_q <= slot_candidate_s6;
      slot_base_s7_q      <= slot_base_s6;
      corrected_s7_q      <= status_s6.corrected;
      uncorrectable_s7_q  <= status_s6.uncorrectable;
    end
  end

  // ---------------------------------------------------------------------------
  // S7: commit and write-back
  // ---------------------------------------------------------------------------

  // Reads never change the slot, so their commit is ignored. A word met
  // uncorrectable is never written, whatever the lane decided.
  assign commit_s7 = valid_s7_q && lane_exp_commit_s7 && request_s7_q.op != EXP_READ &&
      !uncorrectable_s7_q;

  // Write a corrected word back whole, committed or not
  assign write_back_s7 = valid_s7_q && corrected_s7_q;
  assign write_s7 = commit_s7 || write_back_s7;

  assign slot_after_s7 = commit_s7 ? slot_candidate_s7_q : slot_base_s7_q;
  assign exp_lane_slot_s7 = slot_after_s7.view;

  // Pass on the status that the write's flips give the stored word. The syndrome
  // reads 0, because the word is taken from the write and not from the RAM.
  assign status_written_s7 = '{
          corrected: ram_write_corrected,
          uncorrectable: ram_write_uncorrectable,
          syndrome: '0
      };

  // Write the slot, or clear it during initialization
  always_comb begin
    if (!init_done_q) begin
      ram_write_enable = 1'b1;
      ram_write_addr   = init_index_q;
      ram_write_data   = '0;
    end else begin
      ram_write_enable = write_s7;
      ram_write_addr   = local_index(request_s7_q.slot);
      ram_write_data   = slot_after_s7;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s7_q) begin
      slot_after_s8_q   <= slot_after_s7;
      status_after_s8_q <= status_written_s7;
    end
  end

endmodule
