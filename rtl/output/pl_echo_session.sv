// Echo compare for one session

module pl_echo_session
  import pl_pkg::*;
#(
    parameter int unsigned SESSION = 0,
    parameter int unsigned TIME_W  = TIMEOUT_W + 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     init_done,
    input  logic     [TIMEOUT_W-1:0] echo_timeout,
    input  logic     [   TIME_W-1:0] cycle,
    input  logic     [   TIME_W-1:0] age_limit,
    input  logic                     age_enable,
    input  logic                     egress_tvalid,
    input  logic                     egress_tready,
    input  logic     [   BEAT_W-1:0] egress_tdata,
    input  logic                     egress_tlast,
    input  logic                     echo_tvalid,
    input  logic     [   BEAT_W-1:0] echo_tdata,
    input  logic                     echo_tlast,
    output logic                     hold,
    output logic                     trip_valid,
    output pl_trip_t                 trip,
    output logic                     cause_clear,
    output logic                     wdog_message,
    output logic                     wdog_inflight,
    output logic                     stats_match,
    output logic                     stats_fault
);

  localparam int unsigned DEPTH = INFLIGHT_DEPTH;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned CRC_W = 32;
  localparam logic [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [COUNT_W-1:0] HOLD_LEVEL = COUNT_W'(DEPTH - 2);
  localparam logic [SCOPE_W-1:0] SESSION_SCOPE = SCOPE_W'(SCOPE_SESSION_BASE + SESSION);

  typedef enum logic {
    STATE_COMPARE,
    STATE_DRAIN
  } state_e;

  // In-flight storage
  logic      [  CRC_W-1:0] crc_store_q     [DEPTH];
  logic      [ TIME_W-1:0] stamp_store_q   [DEPTH];
  logic      [INDEX_W-1:0] write_index_q;
  logic      [INDEX_W-1:0] read_index_q;
  logic      [COUNT_W-1:0] count_q;

  // Egress side
  logic      [  CRC_W-1:0] egress_crc_q;
  logic      [  CRC_W-1:0] egress_crc_next;
  logic                    egress_fire;
  logic                    push;

  // Echo side
  logic                    echo_fire;
  logic      [  CRC_W-1:0] echo_crc_q;
  logic      [  CRC_W-1:0] echo_crc_next;
  logic                    echo_done;
  logic      [  CRC_W-1:0] echo_value;

  // Compare
  logic      [INDEX_W-1:0] next_index;
  logic      [  CRC_W-1:0] head_crc;
  logic      [  CRC_W-1:0] next_crc;
  logic      [  CRC_W-1:0] push_crc;
  logic                    stored_present;
  logic                    head_present;
  logic                    next_present;
  logic                    head_match;
  logic                    next_match;
  logic      [ TIME_W-1:0] age_diff_q;
  logic                    age_check_q;
  logic                    age_enable_q;
  logic                    head_expired;
  logic                    pop_one;
  logic                    pop_two;
  logic                    flush;
  logic      [INDEX_W-1:0] read_index_next;
  logic      [COUNT_W-1:0] count_next;
  logic                    queue_enable;

  // Trip and drain state
  state_e                  state_q;
  state_e                  state_next;
  logic      [ TIME_W-1:0] wait_q;
  logic                    trip_now;
  pl_cause_e               trip_cause;
  logic      [       31:0] trip_detail;
  logic                    trip_valid_q;
  pl_trip_t                trip_q;
  logic                    hold_q;
  logic                    message_q;
  logic                    match_q;
  logic                    fault_q;

  // Run the CRC of the egress message. The tap is taken straight from the egress
  // output register so that an echo looped back in the same cycle still finds its
  // entry.
  pl_crc32_64 u_egress_crc (
      .crc_in (egress_crc_q),
      .data   (egress_tdata),
      .crc_out(egress_crc_next)
  );

  assign egress_fire = egress_tvalid && egress_tready;
  assign push = egress_fire && egress_tlast;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_crc_q <= CRC_INIT;
    end else if (egress_fire) begin
      egress_crc_q <= egress_tlast ? CRC_INIT : egress_crc_next;
    end
  end

  // Store the final CRC and the cycle of the last beat
  always_ff @(posedge clk) begin
    if (push) begin
      crc_store_q[write_index_q]   <= ~egress_crc_next;
      stamp_store_q[write_index_q] <= cycle;
    end
  end

  // Run the CRC of the echo message on the input beat, so that the compare is made
  // in the cycle the last beat is accepted
  assign echo_fire = echo_tvalid && init_done;

  pl_crc32_64 u_echo_crc (
      .crc_in (echo_crc_q),
      .data   (echo_tdata),
      .crc_out(echo_crc_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      echo_crc_q <= CRC_INIT;
    end else if (echo_fire) begin
      echo_crc_q <= echo_tlast ? CRC_INIT : echo_crc_next;
    end
  end

  assign echo_done = echo_fire && echo_tlast;
  assign echo_value = ~echo_crc_next;

  // Compare the finished echo with the head and the next entry. A CRC pushed in the
  // same cycle is bypassed into whichever of the two it becomes.
  assign push_crc = ~egress_crc_next;
  assign next_index = read_index_q + 1'b1;
  assign stored_present = count_q != '0;
  assign head_crc = stored_present ? crc_store_q[read_index_q] : push_crc;
  assign next_crc = (count_q > COUNT_W'(1)) ? crc_store_q[next_index] : push_crc;
  assign head_present = stored_present || push;
  assign next_present = (count_q > COUNT_W'(1)) || (stored_present && push);
  assign head_match = head_present && (echo_value == head_crc);
  assign next_match = next_present && (echo_value == next_crc);

  // Age the head against the limit, one cycle ahead of the cycle it is checked in.
  // The difference is used only when the head has not moved since, so a new head is
  // first checked in its second cycle at the head. An echo finishing in the cycle the
  // age reaches the timeout is compared first. The enable is registered with the
  // difference, so that it changes in the same cycle as the limit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_diff_q   <= '0;
      age_check_q  <= 1'b0;
      age_enable_q <= 1'b0;
    end else begin
      age_diff_q   <= age_limit - stamp_store_q[read_index_q];
      age_check_q  <= stored_present && !pop_one && !pop_two && !flush;
      age_enable_q <= age_enable;
    end
  end

  assign head_expired = age_check_q && !age_diff_q[TIME_W-1] && age_enable_q;

  // Decide the outcome. Echoes that finish while draining are dropped unchecked.
  always_comb begin
    pop_one = 1'b0;
    pop_two = 1'b0;
    trip_now = 1'b0;
    trip_cause = CAUSE_NONE;
    trip_detail = echo_value;
    if (state_q == STATE_COMPARE) begin
      if (echo_done) begin
        if (head_match) begin
          pop_one = 1'b1;
        end else if (next_match) begin
          pop_two = 1'b1;
          trip_now = 1'b1;
          trip_cause = CAUSE_ECHO_MISSING;
          trip_detail = head_crc;
        end else if (!head_present) begin
          trip_now   = 1'b1;
          trip_cause = CAUSE_ECHO_EXTRA;
        end else begin
          trip_now   = 1'b1;
          trip_cause = CAUSE_ECHO_MISMATCH;
        end
      end else if (head_expired) begin
        pop_one = 1'b1;
        trip_now = 1'b1;
        trip_cause = CAUSE_ECHO_MISSING;
        trip_detail = head_crc;
      end
    end
  end

  // Wait one echo timeout and one more cycle after a trip, then empty the queue
  assign flush = (state_q == STATE_DRAIN) && (wait_q == '0);

  always_comb begin
    state_next = state_q;
    if (trip_now) begin
      state_next = STATE_DRAIN;
    end else if (flush) begin
      state_next = STATE_COMPARE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STATE_COMPARE;
    end else begin
      state_q <= state_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (trip_now) begin
      wait_q <= TIME_W'(echo_timeout) + 1'b1;
    end else if (state_q == STATE_DRAIN && wait_q != '0) begin
      wait_q <= wait_q - 1'b1;
    end
  end

  // Move the queue pointers. A flush keeps only an entry pushed in the same cycle.
  always_comb begin
    read_index_next = read_index_q;
    count_next = count_q;
    if (flush) begin
      read_index_next = write_index_q;
      count_next = COUNT_W'(push);
    end else begin
      if (pop_two) begin
        read_index_next = read_index_q + INDEX_W'(2);
      end else if (pop_one) begin
        read_index_next = read_index_q + INDEX_W'(1);
      end
      count_next = count_q + COUNT_W'(push) - COUNT_W'(pop_one) - (pop_two ? COUNT_W'(2) : '0);
    end
  end

  assign queue_enable = push || pop_one || pop_two || flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q <= '0;
    end else if (push) begin
      write_index_q <= write_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index_q <= '0;
      count_q <= '0;
    end else if (queue_enable) begin
      read_index_q <= read_index_next;
      count_q <= count_next;
    end
  end

  // Register the trip request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trip_valid_q <= 1'b0;
      trip_q <= '0;
    end else begin
      trip_valid_q <= trip_now;
      if (trip_now) begin
        trip_q.cause  <= trip_cause;
        trip_q.scope  <= SESSION_SCOPE;
        trip_q.detail <= trip_detail;
      end
    end
  end

  // Hold starts while draining, and two entries short of full because a message can
  // be in flight and one more can start before the hold is seen
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= (state_next == STATE_DRAIN) || (count_q >= HOLD_LEVEL);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      message_q <= 1'b0;
      match_q   <= 1'b0;
      fault_q   <= 1'b0;
    end else begin
      message_q <= echo_done;
      match_q   <= echo_done && head_match && (state_q == STATE_COMPARE);
      fault_q   <= trip_now;
    end
  end

  assign hold = hold_q;
  assign trip_valid = trip_valid_q;
  assign trip = trip_q;
  assign cause_clear = state_q == STATE_COMPARE;
  assign wdog_message = message_q;
  assign wdog_inflight = count_q != '0;
  assign stats_match = match_q;
  assign stats_fault = fault_q;

endmodule
