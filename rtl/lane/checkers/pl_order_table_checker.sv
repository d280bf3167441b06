// Order table checker

module pl_order_table_checker
  import pl_pkg::*;
  import pl_lane_pkg::*;
#(
    parameter  int unsigned LANE         = 0,
    parameter  int unsigned HANDLE_DEPTH = NUM_HANDLES / NUM_LANES,
    localparam int unsigned ENTRY_W      = $bits(pl_order_entry_t),
    localparam int unsigned ENTRY_CODE_W = ENTRY_W + pl_secded_pkg::check_width(ENTRY_W),
    localparam int unsigned FREE_W       = GEN_W + HANDLE_W - 1,
    localparam int unsigned FREE_CODE_W  = FREE_W + pl_secded_pkg::check_width(FREE_W)
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            lane_ord_allocate_s6,
    input logic                                            ord_lane_free_valid_s6,
    input pl_free_handle_t                                 ord_lane_free_handle_s6,
    input logic                                            lane_ord_release_s6,
    input pl_free_handle_t                                 lane_ord_release_handle_s6,
    input logic            [     QUOTA_W-1:0]              fresh_q,
    input logic            [     QUOTA_W-1:0]              stored_q,
    input logic            [             1:0]              prefetch_count_q,
    input logic                                            inflight_q,
    input logic                                            push_q,
    input logic            [   NUM_PORTS-1:0][QUOTA_W-1:0] held,
    input logic            [             2:0]              lowering,
    input logic                                            lane_ord_drop_s6,
    input logic                                            entry_write_s7,
    input logic            [ENTRY_CODE_W-1:0]              entry_code_s7,
    input logic            [ENTRY_CODE_W-1:0]              entry_flip_s7,
    input logic            [ FREE_CODE_W-1:0]              free_code_s7,
    input logic            [ FREE_CODE_W-1:0]              free_flip_s7
);

  localparam int unsigned INDEX_W = (HANDLE_DEPTH > 1) ? $clog2(HANDLE_DEPTH) : 1;

  logic [HANDLE_DEPTH-1:0] allocated_q;
  logic [     QUOTA_W-1:0] held_total;
  logic [     QUOTA_W-1:0] listed;
  logic [     QUOTA_W-1:0] lost_q;

  // Allocate only a handle that is free, release only one that is allocated
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
    end else begin
      if (lane_ord_allocate_s6) begin
        allocated_q[INDEX_W'(ord_lane_free_handle_s6.handle>>1)] <= 1'b1;
      end
      if (lane_ord_release_s6) begin
        allocated_q[INDEX_W'(lane_ord_release_handle_s6.handle>>1)] <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) lane_ord_allocate_s6 |->
      ord_lane_free_valid_s6 && !allocated_q[INDEX_W'(ord_lane_free_handle_s6.handle >> 1)])
  else $error("pl_order_table_checker: allocated a handle that is not free");

  assert property (@(posedge clk) disable iff (!rst_n) lane_ord_release_s6 |->
      allocated_q[INDEX_W'(lane_ord_release_handle_s6.handle >> 1)])
  else $error("pl_order_table_checker: handle freed twice");

  // Only handles of the table's own lane come and go
  assert property (@(posedge clk) disable iff (!rst_n) lane_ord_allocate_s6 |-> lane_of(
      ord_lane_free_handle_s6.handle
  ) == 1'(LANE))
  else $error("pl_order_table_checker: allocated a handle of the other lane");

  assert property (@(posedge clk) disable iff (!rst_n) lane_ord_release_s6 |-> lane_of(
      lane_ord_release_handle_s6.handle
  ) == 1'(LANE))
  else $error("pl_order_table_checker: released a handle of the other lane");

  assert property (@(posedge clk) disable iff (!rst_n) !(lane_ord_allocate_s6 && lane_ord_release_s6))
  else $error("pl_order_table_checker: allocation and release in one operation");

  // A free-list word is dropped only from the prefetch buffer, by an order that takes nothing
  assert property (@(posedge clk) disable iff (!rst_n) lane_ord_drop_s6 |->
      prefetch_count_q != '0 && !lane_ord_allocate_s6)
  else $error("pl_order_table_checker: free-list word dropped with no word or with an allocation");

  // Count handles lost with their uncorrectable free-list words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= '0;
    end else if (lane_ord_drop_s6 && !lane_ord_allocate_s6) begin
      lost_q <= lost_q + 1'b1;
    end
  end

  // Every handle used since reset is held by one port, waits on the free list or was lost
  // with its free-list word; a freed handle stays in its port's count until it is back on
  // the list
  always_comb begin
    held_total = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      held_total += held[p];
    end
    listed = stored_q + QUOTA_W'(prefetch_count_q) + QUOTA_W'(inflight_q) + QUOTA_W'(push_q);
  end

  assert property (@(posedge clk) disable iff (!rst_n) held_total + listed + lost_q ==
      fresh_q + QUOTA_W'($countones(
      lowering
  )))
  else $error("pl_order_table_checker: handle counts do not add up");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(fresh_q) <= HANDLE_DEPTH)
  else $error("pl_order_table_checker: fresh counter past the table");

  // Every word written is a codeword, but for the bits that injection flips
  logic [ENTRY_CODE_W-ENTRY_W-1:0] entry_syndrome;
  logic [  FREE_CODE_W-FREE_W-1:0] free_syndrome;

  pl_secded_model #(
      .DATA_W(ENTRY_W)
  ) u_entry_check (
      .data         (entry_code_s7[ENTRY_W-1:0]),
      .check        (entry_code_s7[ENTRY_CODE_W-1:ENTRY_W]),
      .data_out     (),
      .syndrome     (entry_syndrome),
      .corrected    (),
      .uncorrectable()
  );

  pl_secded_model #(
      .DATA_W(FREE_W)
  ) u_free_check (
      .data         (free_code_s7[FREE_W-1:0]),
      .check        (free_code_s7[FREE_CODE_W-1:FREE_W]),
      .data_out     (),
      .syndrome     (free_syndrome),
      .corrected    (),
      .uncorrectable()
  );

  assert property (@(posedge clk) disable iff (!rst_n) entry_write_s7 |->
      (entry_syndrome == '0) == (entry_flip_s7 == '0))
  else $error("pl_order_table_checker: entry written as no codeword, or injected without error");

  assert property (@(posedge clk) disable iff (!rst_n) push_q |->
      (free_syndrome == '0) == (free_flip_s7 == '0))
  else
    $error(
        "pl_order_table_checker: free-list word written as no codeword, or injected without error"
    );


endmodule
