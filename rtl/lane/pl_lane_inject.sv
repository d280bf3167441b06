// Error injection into entry and free-list writes

module pl_lane_inject
  import pl_pkg::*;
  import pl_lane_pkg::*;
#(
    parameter  int unsigned LANE         = 0,
    localparam int unsigned ENTRY_DATA_W = $bits(pl_order_entry_t),
    localparam int unsigned ENTRY_CODE_W = ENTRY_DATA_W + pl_secded_pkg::check_width(ENTRY_DATA_W)
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  pl_inject_t                                    lane_inject,
    input  logic           [HANDLE_W-1:0]                 lane_inject_handle_s6,
    input  logic                                          lane_inject_entry_write_s7,
    input  logic                                          lane_inject_free_push_s7,
    output logic                                          inject_entry_s7,
    output logic                                          inject_free_s7,
    output logic           [         1:0]                 inject_enable_s7,
    output logic           [         1:0][CODE_POS_W-1:0] inject_position_s7,
    output pl_mem_status_t                                inject_entry_status_s6,
    output pl_mem_status_t                                inject_entry_status_s7,
    output logic                                          inject_lane_done
);

  logic       open;
  logic       repeat_value;
  logic       entry_match_s6;
  logic       free_match_s6;
  logic       entry_q;
  logic       free_q;
  logic       fired_q;
  pl_inject_t value_q;

  // Errors an entry word carries after the enabled flips
  function automatic pl_mem_status_t flip_status(logic [1:0] enable,
                                                 logic [1:0][CODE_POS_W-1:0] position);
    logic [1:0] lands;
    pl_mem_status_t status;
    for (int unsigned f = 0; f < 2; f++) begin
      lands[f] = enable[f] && 32'(position[f]) < ENTRY_CODE_W;
    end
    status = '0;
    status.corrected = lands[0] ^ lands[1];
    status.uncorrectable = &lands && position[0] != position[1];
    return status;
  endfunction

  // Compare a stage ahead of the write. One arming flips one write only, so the value that
  // took the flips matches nothing in the cycle of the flip, nor after it until the register
  // reads disarmed. A value written over it before the flip is a new arming and can match in
  // the flip cycle, as it can in the other lane and in the slot table.
  assign inject_lane_done = inject_entry_s7 || inject_free_s7;
  assign repeat_value = inject_lane_done && lane_inject == value_q;
  assign open = lane_inject.armed && lane_inject.lane == 1'(LANE) && !fired_q && !repeat_value;
  assign entry_match_s6 = open && lane_inject.table_id == MEM_ENTRY &&
      lane_inject.index == MEM_INDEX_W'(lane_inject_handle_s6 >> 1);
  assign free_match_s6 = open && lane_inject.table_id == MEM_FREE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= 1'b0;
      free_q  <= 1'b0;
      fired_q <= 1'b0;
    end else begin
      entry_q <= entry_match_s6;
      free_q  <= free_match_s6;
      fired_q <= inject_lane_done || (fired_q && lane_inject.armed);
    end
  end

  always_ff @(posedge clk) begin
    if (entry_match_s6 || free_match_s6) begin
      value_q <= lane_inject;
    end
  end

  // Flip the write of the matched stage
  assign inject_entry_s7 = entry_q && lane_inject_entry_write_s7;
  assign inject_free_s7 = free_q && lane_inject_free_push_s7;
  assign inject_enable_s7 = value_q.enable;
  assign inject_position_s7 = value_q.position;

  // A copy forwarded from a flipped write carries the errors a later read would find
  assign inject_entry_status_s6 = entry_match_s6 ? flip_status(
      lane_inject.enable, lane_inject.position
  ) : '0;
  assign inject_entry_status_s7 = entry_q ? flip_status(value_q.enable, value_q.position) : '0;

endmodule
