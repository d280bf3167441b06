// Port and account token buckets

module pl_rate_limiter
  import pl_pkg::*;
  import pl_lane_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  pl_cfg_t                    cfg,
    input  logic                       lane_rate_consume_s6,
    input  logic    [      PORT_W-1:0] lane_rate_port_s6,
    input  logic    [   ACCOUNT_W-1:0] lane_rate_account_s6,
    output logic    [   NUM_PORTS-1:0] rate_lane_port_token,
    output logic    [NUM_ACCOUNTS-1:0] rate_lane_account_token
);

  localparam int unsigned BUCKETS = NUM_PORTS + NUM_ACCOUNTS;
  localparam int unsigned REFILL_W = LEVEL_W + 1;
  localparam logic [LEVEL_W-1:0] ONE_TOKEN = {{(LEVEL_W - 17) {1'b0}}, 1'b1, 16'h0000};

  logic [BUCKETS-1:0][ RATE_W-1:0] rate;
  logic [BUCKETS-1:0][DEPTH_W-1:0] depth;
  logic [BUCKETS-1:0]              consume;
  logic [BUCKETS-1:0]              token;

  // Gather the bucket settings, ports first
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      rate[p]    = cfg.port_rate[p];
      depth[p]   = cfg.port_depth[p];
      consume[p] = lane_rate_consume_s6 && lane_rate_port_s6 == PORT_W'(p);
    end
    for (int unsigned a = 0; a < NUM_ACCOUNTS; a++) begin
      rate[NUM_PORTS+a]    = cfg.account_rate[a];
      depth[NUM_PORTS+a]   = cfg.account_depth[a];
      consume[NUM_PORTS+a] = lane_rate_consume_s6 && lane_rate_account_s6 == ACCOUNT_W'(a);
    end
  end

  // Refill every cycle up to the depth; a passing decision takes one token after it
  for (genvar b = 0; b < BUCKETS; b++) begin : g_bucket
    logic [ LEVEL_W-1:0] level_q;
    logic [REFILL_W-1:0] refill;
    logic [ LEVEL_W-1:0] cap;
    logic                over;
    logic [ LEVEL_W-1:0] kept;
    logic [ LEVEL_W-1:0] taken;

    assign refill = REFILL_W'(level_q) + REFILL_W'(rate[b]);
    assign cap = {depth[b], 16'h0000};
    assign over = refill > REFILL_W'(cap);
    assign kept = over ? cap : refill[LEVEL_W-1:0];
    assign taken = over ? cap - ONE_TOKEN : refill[LEVEL_W-1:0] - ONE_TOKEN;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        level_q <= '0;
      end else begin
        level_q <= consume[b] ? taken : kept;
      end
    end

    assign token[b] = level_q[LEVEL_W-1:16] != '0;
  end

  assign rate_lane_port_token    = token[NUM_PORTS-1:0];
  assign rate_lane_account_token = token[BUCKETS-1:NUM_PORTS];

endmodule
