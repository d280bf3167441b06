// Drop-copy record ingest

module pl_dropcopy_ingest
  import pl_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  init_done,
    input  logic                                  dropcopy_tvalid,
    output logic                                  dropcopy_tready,
    input  logic       [BEAT_W-1:0]               dropcopy_tdata,
    input  logic                                  dropcopy_tlast,
    output logic                                  dc_seq_valid_s0,
    output pl_dc_rec_t                            dc_seq_record_s0,
    output logic       [       2:0]               dc_seq_ahead_valid,
    output logic       [       2:0][HANDLE_W-1:0] dc_seq_ahead_handle,
    output logic                                  lane_wdog_dropcopy,
    output logic                                  lane_stats_dropcopy_applied,
    output logic                                  lane_stats_dropcopy_discarded
);

  localparam int unsigned DELAY = 3;
  localparam int unsigned COUNT_W = 3;
  localparam logic [COUNT_W-1:0] LAST_BEAT = COUNT_W'(DROPCOPY_BEATS - 1);
  localparam logic [COUNT_W-1:0] OVERLONG = COUNT_W'(DROPCOPY_BEATS);

  logic                                        beat_fire;
  logic       [       COUNT_W-1:0]             count_q;
  logic       [DROPCOPY_BEATS-2:0][BEAT_W-1:0] beats_q;
  logic       [DROPCOPY_BEATS-1:0][BEAT_W-1:0] beats_now;
  pl_dc_rec_t                                  record_now;
  logic                                        record_done;
  logic                                        record_good;
  logic                                        record_to_lane;
  logic                                        heartbeat;

  logic       [         DELAY-1:0]             delay_valid_q;
  pl_dc_rec_t                                  delay_record_q [DELAY];
  logic                                        wdog_q;
  logic                                        applied_q;
  logic                                        discarded_q;

  assign dropcopy_tready = init_done;
  assign beat_fire = dropcopy_tvalid && init_done;

  // Count beats; a record longer than four beats is marked and consumed to tlast
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (beat_fire) begin
      if (dropcopy_tlast) begin
        count_q <= '0;
      end else if (count_q != OVERLONG) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  // Capture beats 0 to 2; beat 3 is taken from the bus with tlast
  for (genvar b = 0; b < DROPCOPY_BEATS - 1; b++) begin : g_beat
    always_ff @(posedge clk) begin
      if (beat_fire && count_q == COUNT_W'(b)) begin
        beats_q[b] <= dropcopy_tdata;
      end
    end
  end

  assign beats_now = {dropcopy_tdata, beats_q};

  assign record_now = pl_dc_unpack(beats_now);

  // Judge the record at its last beat
  assign record_done = beat_fire && dropcopy_tlast;
  assign record_good = record_done && count_q == LAST_BEAT &&
      record_now.rtype inside {DC_ACK, DC_EXCH_REJECT, DC_FILL, DC_CANCELLED, DC_REPLACED,
                               DC_CANCEL_REJECT, DC_REPLACE_REJECT, DC_HEARTBEAT};
  assign heartbeat = record_now.rtype == DC_HEARTBEAT;
  assign record_to_lane = record_good && !heartbeat;

  // Delay to the lane's select stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[DELAY-2:0], record_to_lane};
    end
  end

  always_ff @(posedge clk) begin
    if (record_to_lane) begin
      delay_record_q[0] <= record_now;
    end
    for (int unsigned i = 1; i < DELAY; i++) begin
      if (delay_valid_q[i-1]) begin
        delay_record_q[i] <= delay_record_q[i-1];
      end
    end
  end

  assign dc_seq_valid_s0 = delay_valid_q[DELAY-1];
  assign dc_seq_record_s0 = delay_record_q[DELAY-1];

  // Handles that reach select within the next four cycles. A record whose token beat
  // is in hand may finish in this or the next cycle, so it counts whatever comes next.
  assign dc_seq_ahead_valid[0] = delay_valid_q[1];
  assign dc_seq_ahead_handle[0] = delay_record_q[1].token[HANDLE_W-1:0];
  assign dc_seq_ahead_valid[1] = delay_valid_q[0];
  assign dc_seq_ahead_handle[1] = delay_record_q[0].token[HANDLE_W-1:0];
  assign dc_seq_ahead_valid[2] = count_q >= COUNT_W'(2) && count_q != OVERLONG;
  assign dc_seq_ahead_handle[2] = beats_q[1][HANDLE_W-1:0];

  // Watchdog and statistics pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdog_q      <= 1'b0;
      applied_q   <= 1'b0;
      discarded_q <= 1'b0;
    end else begin
      wdog_q      <= record_done;
      applied_q   <= record_to_lane;
      discarded_q <= record_done && !record_good;
    end
  end

  assign lane_wdog_dropcopy = wdog_q;
  assign lane_stats_dropcopy_applied = applied_q;
  assign lane_stats_dropcopy_discarded = discarded_q;

endmodule
