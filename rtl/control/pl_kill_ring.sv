// Kill event ring

module pl_kill_ring
  import pl_pkg::*;
  import pl_control_pkg::*;
#(
    parameter  int unsigned BATCH_DEPTH = 8,
    localparam int unsigned RING_ADDR_W = $clog2(EVENT_RING_DEPTH)
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic      [            TOD_W-1:0]              tod,
    input  logic      [NUM_CONTROL_PORTS-1:0]              manual_valid,
    input  logic      [NUM_CONTROL_PORTS-1:0][SCOPE_W-1:0] manual_scope,
    input  logic      [    NUM_WATCHDOGS-1:0]              wdog_valid,
    input  logic      [     NUM_SESSIONS-1:0]              echo_valid,
    input  pl_trip_t  [     NUM_SESSIONS-1:0]              echo_trip,
    input  logic                                           mem_valid,
    input  pl_trip_t                                       mem_trip,
    input  logic      [        NUM_LANES-1:0]              lane_valid,
    input  pl_trip_t  [        NUM_LANES-1:0]              lane_trip,
    input  logic                                           reset_valid,
    input  logic      [          SCOPE_W-1:0]              reset_scope,
    input  logic      [          NONCE_W-1:0]              reset_nonce,
    input  logic                                           arm_valid,
    input  logic      [          SCOPE_W-1:0]              arm_scope,
    input  logic                                           ring_read,
    input  logic      [      RING_ADDR_W-1:0]              ring_select,
    output pl_event_t                                      ring_record,
    output logic      [                 31:0]              ring_count,
    output logic      [                 31:0]              ring_lost,
    output logic                                           ring_overflow
);

  // Everything recorded in one cycle
  typedef struct packed {
    logic [NUM_EVENT_SOURCES-1:0]              valid;
    logic [TOD_W-1:0]                          time_of_day;
    logic [NUM_CONTROL_PORTS-1:0][SCOPE_W-1:0] manual_scope;
    pl_trip_t [NUM_SESSIONS-1:0]               echo_trip;
    pl_trip_t                                  mem_trip;
    pl_trip_t [NUM_LANES-1:0]                  lane_trip;
    logic [SCOPE_W-1:0]                        reset_scope;
    logic [NONCE_W-1:0]                        reset_nonce;
    logic [SCOPE_W-1:0]                        arm_scope;
  } batch_t;

  localparam int unsigned BATCH_W = $bits(batch_t);
  localparam int unsigned COUNT_W = $clog2(BATCH_DEPTH + 1);
  localparam int unsigned LOST_W = 32;
  localparam int unsigned SOURCES_W = $clog2(NUM_EVENT_SOURCES + 1);

  batch_t batch_in;
  batch_t batch_head;
  logic batch_event;
  logic batch_push;
  logic batch_pop;
  logic batch_empty;
  logic batch_full;
  logic [COUNT_W-1:0] batch_count;
  logic batch_drop;
  logic [SOURCES_W-1:0] drop_records;
  logic [LOST_W:0] lost_sum;
  logic [LOST_W-1:0] lost_q;
  logic overflow_q;

  logic [NUM_EVENT_SOURCES-1:0] done_q;
  logic [NUM_EVENT_SOURCES-1:0] pending;
  logic [NUM_EVENT_SOURCES-1:0] pick;
  logic pick_valid;
  pl_event_t pick_record;
  logic drain_advance;

  logic record_valid_q;
  pl_event_t record_q;
  logic [31:0] count_q;
  logic select_written;
  logic read_written_q;
  pl_event_t ram_write_data;
  logic ram_write;
  logic ram_enable;
  logic [RING_ADDR_W-1:0] ram_addr;
  logic [$bits(pl_event_t)-1:0] ram_read_data;

  // Gather one cycle of events
  always_comb begin
    batch_in = '0;
    batch_in.valid[EVENT_DESK] = manual_valid[CONTROL_DESK];
    batch_in.valid[EVENT_SAFETY] = manual_valid[CONTROL_SAFETY];
    batch_in.valid[EVENT_WDOG_BASE+:NUM_WATCHDOGS] = wdog_valid;
    batch_in.valid[EVENT_ECHO_BASE+:NUM_SESSIONS] = echo_valid;
    batch_in.valid[EVENT_MEMORY] = mem_valid;
    batch_in.valid[EVENT_LANE_BASE+:NUM_LANES] = lane_valid;
    batch_in.valid[EVENT_RESET_SOURCE] = reset_valid;
    batch_in.valid[EVENT_ARM_SOURCE] = arm_valid;
    batch_in.time_of_day = tod;
    batch_in.manual_scope = manual_scope;
    batch_in.echo_trip = echo_trip;
    batch_in.mem_trip = mem_trip;
    batch_in.lane_trip = lane_trip;
    batch_in.reset_scope = reset_scope;
    batch_in.reset_nonce = reset_nonce;
    batch_in.arm_scope = arm_scope;
  end

  assign batch_event = |batch_in.valid;

  pl_fifo #(
      .WIDTH(BATCH_W),
      .DEPTH(BATCH_DEPTH)
  ) u_batch_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (batch_push),
      .push_data(batch_in),
      .pop      (batch_pop),
      .pop_data (batch_head),
      .empty    (batch_empty),
      .full     (batch_full),
      .count    (batch_count)
  );

  // Lose the newest cycle's records when the queue is full and nothing leaves it
  assign batch_drop = batch_event && batch_full && !batch_pop;
  assign batch_push = batch_event && !batch_drop;
  assign drop_records = SOURCES_W'($countones(batch_in.valid));
  assign lost_sum = {1'b0, lost_q} + (LOST_W + 1)'(drop_records);

  // Count lost records, saturating, and flag the overflow until reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q     <= '0;
      overflow_q <= 1'b0;
    end else if (batch_drop) begin
      lost_q     <= lost_sum[LOST_W] ? '1 : lost_sum[LOST_W-1:0];
      overflow_q <= 1'b1;
    end
  end

  // Pick the first event of the head batch not yet written
  assign pending = batch_empty ? '0 : batch_head.valid & ~done_q;
  assign pick = pending & (~pending + 1'b1);
  assign pick_valid = |pending;

  // Build the picked record
  always_comb begin
    pick_record = '0;
    pick_record.time_of_day = batch_head.time_of_day;
    pick_record.kind = EVENT_TRIP;
    for (int unsigned i = 0; i < NUM_EVENT_SOURCES; i++) begin
      if (pick[i]) begin
        if (i == EVENT_DESK) begin
          pick_record.cause = CAUSE_MANUAL_DESK;
          pick_record.scope = batch_head.manual_scope[CONTROL_DESK];
        end else if (i == EVENT_SAFETY) begin
          pick_record.cause = CAUSE_MANUAL_SAFETY;
          pick_record.scope = batch_head.manual_scope[CONTROL_SAFETY];
        end else if (i < EVENT_ECHO_BASE) begin
          pick_record.cause  = pl_wdog_cause(i - EVENT_WDOG_BASE);
          pick_record.scope  = pl_wdog_scope(i - EVENT_WDOG_BASE);
          pick_record.detail = i - EVENT_WDOG_BASE;
        end else if (i < EVENT_MEMORY) begin
          pick_record.cause  = batch_head.echo_trip[i-EVENT_ECHO_BASE].cause;
          pick_record.scope  = batch_head.echo_trip[i-EVENT_ECHO_BASE].scope;
          pick_record.detail = batch_head.echo_trip[i-EVENT_ECHO_BASE].detail;
        end else if (i == EVENT_MEMORY) begin
          pick_record.cause  = batch_head.mem_trip.cause;
          pick_record.scope  = batch_head.mem_trip.scope;
          pick_record.detail = batch_head.mem_trip.detail;
        end else if (i < EVENT_RESET_SOURCE) begin
          pick_record.cause  = batch_head.lane_trip[i-EVENT_LANE_BASE].cause;
          pick_record.scope  = batch_head.lane_trip[i-EVENT_LANE_BASE].scope;
          pick_record.detail = batch_head.lane_trip[i-EVENT_LANE_BASE].detail;
        end else if (i == EVENT_RESET_SOURCE) begin
          pick_record.kind   = EVENT_RESET;
          pick_record.cause  = CAUSE_NONE;
          pick_record.scope  = batch_head.reset_scope;
          pick_record.detail = 32'(batch_head.reset_nonce);
        end else begin
          pick_record.kind  = EVENT_ARM;
          pick_record.cause = CAUSE_NONE;
          pick_record.scope = batch_head.arm_scope;
        end
      end
    end
  end

  // Advance while the record register is free or being written
  assign drain_advance = pick_valid && (!record_valid_q || ram_write);
  assign batch_pop = drain_advance && (pending == pick);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
    end else if (drain_advance) begin
      done_q <= batch_pop ? '0 : done_q | pick;
    end
  end

  // Hold the record in a register ahead of the RAM
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid_q <= 1'b0;
    end else if (drain_advance || ram_write) begin
      record_valid_q <= drain_advance;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_advance) begin
      record_q <= pick_record;
    end
  end

  // Count records written since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (ram_write) begin
      count_q <= count_q + 1'b1;
    end
  end

  // Give register reads the RAM port first, while the record waits in its register
  assign ram_write  = record_valid_q && !ring_read;
  assign ram_enable = ring_read || ram_write;
  assign ram_addr   = ring_read ? ring_select : count_q[RING_ADDR_W-1:0];

  always_comb begin
    ram_write_data = record_q;
    ram_write_data.serial = count_q[7:0];
  end

  pl_ram_1rw #(
      .WIDTH($bits(pl_event_t)),
      .DEPTH(EVENT_RING_DEPTH)
  ) u_ring_ram (
      .clk         (clk),
      .enable      (ram_enable),
      .write_enable(ram_write),
      .addr        (ram_addr),
      .write_data  (ram_write_data),
      .read_data   (ram_read_data)
  );

  // Read entries not written since reset as zero, whatever the RAM holds
  assign select_written = count_q[31:RING_ADDR_W] != '0 || ring_select < count_q[RING_ADDR_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_written_q <= 1'b0;
    end else if (ring_read) begin
      read_written_q <= select_written;
    end
  end

  assign ring_record = read_written_q ? pl_event_t'(ram_read_data) : '0;
  assign ring_count = count_q;
  assign ring_lost = lost_q;
  assign ring_overflow = overflow_q;

endmodule
