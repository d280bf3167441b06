// Lane memory status and events

module pl_lane_memory
  import pl_pkg::*;
  import pl_lane_pkg::*;
#(
    parameter int unsigned LANE         = 0,
    parameter int unsigned HANDLE_DEPTH = NUM_HANDLES / NUM_LANES
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic           [    EPOCH_W-1:0] epoch,
    input  logic           [    QUOTA_W-1:0] ord_mem_fresh_count,
    input  logic                             lane_mem_valid_s2,
    input  pl_lane_op_t                      lane_mem_op_s2,
    input  pl_mem_status_t                   lane_mem_status_s2,
    input  logic           [   HANDLE_W-1:0] ord_mem_free_handle_s6,
    input  logic                             lane_mem_allocate_s7,
    input  logic                             match_mem_exp_valid_s3,
    input  logic           [     SLOT_W-1:0] match_mem_slot_s3,
    input  logic                             exp_mem_corrected_s6,
    input  logic                             exp_mem_uncorrectable_s6,
    input  logic           [ SYNDROME_W-1:0] exp_mem_syndrome_s6,
    input  pl_mem_status_t                   ord_mem_free_status_s6,
    input  logic           [MEM_INDEX_W-1:0] ord_mem_free_index_s6,
    input  logic                             lane_mem_allocate_s6,
    input  logic                             lane_mem_drop_s6,
    output pl_mem_status_t                   mem_lane_status_s6,
    output logic                             mem_lane_entry_bad_s6,
    output logic                             mem_lane_entry_fixed_s6,
    output logic                             lane_mem_event_valid,
    output pl_mem_event_t                    lane_mem_event,
    output logic                             lane_mem_scrub_pass
);

  localparam int unsigned FIRST = 3;
  localparam int unsigned LAST = 6;

  // Entry result of an operation on its way to the decision
  typedef struct packed {
    logic                base;
    logic                always_counts;
    logic                ahead;
    logic                hit;
    logic [HANDLE_W-1:0] handle;
    pl_mem_status_t      status;
    logic                scrub_last;
  } track_t;

  // ---------------------------------------------------------------------------
  // S2: does the entry result count
  // ---------------------------------------------------------------------------

  pl_msg_t       msg;
  pl_dc_rec_t    record;
  pl_table_cmd_t command;
  pl_token_t     token;
  logic          epoch_ok;
  logic          handle_current;
  track_t        track_s2;

  assign msg = lane_mem_op_s2.payload.msg;
  assign record = lane_mem_op_s2.payload.dropcopy.record;
  assign command = lane_mem_op_s2.payload.table_cmd.command;
  assign token = (lane_mem_op_s2.source == SRC_DROPCOPY) ? record.token : msg.token;
  assign epoch_ok = token.epoch == epoch;

  // A handle of this lane below the never-used count
  assign handle_current = lane_mem_op_s2.handle[0] == 1'(LANE) &&
      32'(lane_mem_op_s2.handle >> 1) < HANDLE_DEPTH &&
      QUOTA_W'(lane_mem_op_s2.handle >> 1) < ord_mem_fresh_count;

  always_comb begin
    track_s2 = '0;
    track_s2.handle = lane_mem_op_s2.handle;
    track_s2.status = lane_mem_status_s2;
    track_s2.scrub_last = lane_mem_op_s2.source == SRC_SCRUB &&
        lane_mem_op_s2.payload.scrub.scrub.last;
    case (lane_mem_op_s2.source)
      SRC_MESSAGE, SRC_DROPCOPY: track_s2.base = epoch_ok && handle_current;
      SRC_WALK, SRC_SCRUB: track_s2.base = handle_current;
      SRC_TABLE: begin
        track_s2.base = command.table_id == TABLE_ORDER && !command.repair && handle_current;
      end
      SRC_UNWIND, SRC_DEADLINE: begin
        track_s2.base = 1'b1;
        track_s2.always_counts = 1'b1;
      end
      default: begin
      end
    endcase
    track_s2.base &= lane_mem_op_s2.uses_handle;
  end

  // ---------------------------------------------------------------------------
  // S3 to S6: new orders just ahead that take the handle
  // ---------------------------------------------------------------------------

  // A new order among the 4 ahead may take the handle after the read, and the result then
  // does not count. Each stage compares with the handle the order in S6 would take, and a
  // stage later learns from S7 whether it took it.
  logic   [LAST:FIRST] valid_q;
  track_t              track_q   [FIRST:LAST];
  track_t              track_view[FIRST:LAST];

  for (genvar s = FIRST; s <= LAST; s++) begin : g_track
    always_comb begin
      track_view[s] = track_q[s];
      track_view[s].ahead = track_q[s].ahead || (track_q[s].hit && lane_mem_allocate_s7);
    end

    logic   load;
    track_t next;

    if (s == FIRST) begin : g_first
      assign load = lane_mem_valid_s2;
      always_comb begin
        next = track_s2;
        next.hit = track_s2.handle == ord_mem_free_handle_s6;
      end
    end else begin : g_next
      assign load = valid_q[s-1];
      always_comb begin
        next = track_view[s-1];
        next.hit = track_view[s-1].handle == ord_mem_free_handle_s6;
      end
    end

    always_ff @(posedge clk) begin
      if (load) begin
        track_q[s] <= next;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LAST-1:FIRST], lane_mem_valid_s2};
    end
  end

  // Slot of the exposure request, for the event
  logic [SLOT_W-1:0] slot_q[FIRST+1:LAST];

  always_ff @(posedge clk) begin
    if (valid_q[FIRST]) begin
      slot_q[FIRST+1] <= match_mem_exp_valid_s3 ? match_mem_slot_s3 : '0;
    end
    for (int unsigned s = FIRST + 2; s <= LAST; s++) begin
      if (valid_q[s-1]) begin
        slot_q[s] <= slot_q[s-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // S6: entry result and memory event
  // ---------------------------------------------------------------------------

  logic needed_s6;

  assign needed_s6 = valid_q[LAST] && track_view[LAST].base &&
      (track_view[LAST].always_counts || !track_view[LAST].ahead);
  assign mem_lane_status_s6 = track_q[LAST].status;
  assign mem_lane_entry_bad_s6 = needed_s6 && track_q[LAST].status.uncorrectable;
  assign mem_lane_entry_fixed_s6 = needed_s6 && track_q[LAST].status.corrected;

  pl_mem_event_t event_s6;
  logic          event_valid_q;
  pl_mem_event_t event_q;
  logic          scrub_pass_q;

  // Record the uncorrectable word of the lowest table number
  always_comb begin
    event_s6 = '0;
    event_s6.corrected[MEM_SLOT] = exp_mem_corrected_s6;
    event_s6.corrected[MEM_ENTRY] = mem_lane_entry_fixed_s6;
    event_s6.corrected[MEM_FREE] = lane_mem_allocate_s6 && ord_mem_free_status_s6.corrected;
    event_s6.uncorrectable[MEM_SLOT] = exp_mem_uncorrectable_s6;
    event_s6.uncorrectable[MEM_ENTRY] = mem_lane_entry_bad_s6;
    event_s6.uncorrectable[MEM_FREE] = lane_mem_drop_s6;
    if (exp_mem_uncorrectable_s6) begin
      event_s6.table_id = MEM_SLOT;
      event_s6.index = MEM_INDEX_W'(slot_q[LAST][SLOT_W-1:1]);
      event_s6.syndrome = exp_mem_syndrome_s6;
    end else if (mem_lane_entry_bad_s6) begin
      event_s6.table_id = MEM_ENTRY;
      event_s6.index = MEM_INDEX_W'(track_q[LAST].handle >> 1);
      event_s6.syndrome = track_q[LAST].status.syndrome;
    end else if (lane_mem_drop_s6) begin
      event_s6.table_id = MEM_FREE;
      event_s6.index = ord_mem_free_index_s6;
      event_s6.syndrome = ord_mem_free_status_s6.syndrome;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q <= 1'b0;
      scrub_pass_q  <= 1'b0;
    end else begin
      event_valid_q <= valid_q[LAST] && (event_s6.corrected != '0 || event_s6.uncorrectable != '0);
      scrub_pass_q  <= valid_q[LAST] && track_q[LAST].scrub_last;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[LAST]) begin
      event_q <= event_s6;
    end
  end

  assign lane_mem_event_valid = event_valid_q;
  assign lane_mem_event = event_q;
  assign lane_mem_scrub_pass = scrub_pass_q;

endmodule
