// Heartbeat watchdogs

module pl_watchdog
  import pl_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  pl_cfg_t                     cfg,
    input  logic    [NUM_WATCHDOGS-1:0] wdog_heartbeat,
    input  logic    [NUM_WATCHDOGS-1:0] wdog_qualify,
    input  logic    [NUM_WATCHDOGS-1:0] reg_wdog_timeout_write,
    output logic    [NUM_WATCHDOGS-1:0] wdog_kill_expire,
    output logic    [NUM_WATCHDOGS-1:0] wdog_kill_clear
);

  for (genvar i = 0; i < NUM_WATCHDOGS; i++) begin : g_timer
    logic [TIMEOUT_W-1:0] timeout;
    logic [TIMEOUT_W-1:0] count_q;
    logic                 expired_q;
    logic                 expire_q;
    logic                 enabled;
    logic                 reached;
    logic                 restart;
    logic                 fire;

    assign timeout = cfg.watchdog_timeout[i];
    assign enabled = timeout != '0;
    assign reached = count_q >= timeout;

    // Restart on a heartbeat or a timeout write, and hold at zero while disabled or not qualified
    assign restart = wdog_heartbeat[i] || reg_wdog_timeout_write[i] || !enabled || !wdog_qualify[i];

    // Expire once per starvation; a heartbeat in the same cycle wins
    assign fire = enabled && reached && !expired_q && !wdog_heartbeat[i];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (restart) begin
        count_q <= '0;
      end else if (!reached && !expired_q) begin
        count_q <= count_q + 1'b1;
      end
    end

    // Keep the expired flag through a qualify drop, and clear it on a heartbeat or disable
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expired_q <= 1'b0;
      end else if (wdog_heartbeat[i] || !enabled) begin
        expired_q <= 1'b0;
      end else if (fire) begin
        expired_q <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expire_q <= 1'b0;
      end else begin
        expire_q <= fire;
      end
    end

    assign wdog_kill_expire[i] = expire_q;
    assign wdog_kill_clear[i]  = !expired_q;
  end

endmodule
