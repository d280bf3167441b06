// Echo comparator

module pl_echo
  import pl_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    init_done,
    input  pl_cfg_t                                 cfg,
    input  logic     [NUM_SESSIONS-1:0]             egress_tvalid,
    input  logic     [NUM_SESSIONS-1:0]             egress_tready,
    input  logic     [NUM_SESSIONS-1:0][BEAT_W-1:0] egress_tdata,
    input  logic     [NUM_SESSIONS-1:0]             egress_tlast,
    input  logic     [NUM_SESSIONS-1:0]             echo_tvalid,
    output logic     [NUM_SESSIONS-1:0]             echo_tready,
    input  logic     [NUM_SESSIONS-1:0][BEAT_W-1:0] echo_tdata,
    input  logic     [NUM_SESSIONS-1:0]             echo_tlast,
    output logic     [NUM_SESSIONS-1:0]             echo_egr_hold,
    output logic     [NUM_SESSIONS-1:0]             echo_kill_trip_valid,
    output pl_trip_t [NUM_SESSIONS-1:0]             echo_kill_trip,
    output logic     [NUM_SESSIONS-1:0]             echo_kill_clear,
    output logic     [NUM_SESSIONS-1:0]             echo_wdog_message,
    output logic     [NUM_SESSIONS-1:0]             echo_wdog_inflight,
    output logic     [NUM_SESSIONS-1:0]             echo_stats_match,
    output logic     [NUM_SESSIONS-1:0]             echo_stats_fault
);

  // Widen time by one bit so that an age difference compares by sign
  localparam int unsigned TIME_W = TIMEOUT_W + 1;

  logic [TIME_W-1:0] cycle_q;
  logic [TIME_W-1:0] age_offset_q;
  logic [TIME_W-1:0] age_limit_q;
  logic              age_offset_enable_q;
  logic              age_limit_enable_q;

  // Count cycles for the age stamps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // Register the push cycle of an entry that reaches the timeout in the next cycle.
  // The offset is registered first to keep each stage to one add, so a new timeout
  // takes effect three cycles after the register changes. The ageing enable goes
  // through the same stages, because the limit is stale until they have filled.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_offset_q        <= '0;
      age_limit_q         <= '0;
      age_offset_enable_q <= 1'b0;
      age_limit_enable_q  <= 1'b0;
    end else begin
      age_offset_q        <= TIME_W'(2) - TIME_W'(cfg.echo_timeout);
      age_limit_q         <= cycle_q + age_offset_q;
      age_offset_enable_q <= cfg.echo_timeout != '0;
      age_limit_enable_q  <= age_offset_enable_q;
    end
  end

  assign echo_tready = {NUM_SESSIONS{init_done}};

  // Compare each session
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_session
    pl_echo_session #(
        .SESSION(s),
        .TIME_W (TIME_W)
    ) u_session (
        .clk          (clk),
        .rst_n        (rst_n),
        .init_done    (init_done),
        .echo_timeout (cfg.echo_timeout),
        .cycle        (cycle_q),
        .age_limit    (age_limit_q),
        .age_enable   (age_limit_enable_q),
        .egress_tvalid(egress_tvalid[s]),
        .egress_tready(egress_tready[s]),
        .egress_tdata (egress_tdata[s]),
        .egress_tlast (egress_tlast[s]),
        .echo_tvalid  (echo_tvalid[s]),
        .echo_tdata   (echo_tdata[s]),
        .echo_tlast   (echo_tlast[s]),
        .hold         (echo_egr_hold[s]),
        .trip_valid   (echo_kill_trip_valid[s]),
        .trip         (echo_kill_trip[s]),
        .cause_clear  (echo_kill_clear[s]),
        .wdog_message (echo_wdog_message[s]),
        .wdog_inflight(echo_wdog_inflight[s]),
        .stats_match  (echo_stats_match[s]),
        .stats_fault  (echo_stats_fault[s])
    );
  end

endmodule
