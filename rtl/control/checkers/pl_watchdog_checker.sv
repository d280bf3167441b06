// Watchdog checker

module pl_watchdog_checker
  import pl_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input pl_cfg_t                     cfg,
    input logic    [NUM_WATCHDOGS-1:0] wdog_heartbeat,
    input logic    [NUM_WATCHDOGS-1:0] wdog_kill_expire,
    input logic    [NUM_WATCHDOGS-1:0] wdog_kill_clear
);

  for (genvar i = 0; i < NUM_WATCHDOGS; i++) begin : g_timer
    logic starved_q;

    // Expired since the last heartbeat or disable
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        starved_q <= 1'b0;
      end else if (wdog_heartbeat[i] || cfg.watchdog_timeout[i] == '0) begin
        starved_q <= 1'b0;
      end else if (wdog_kill_expire[i]) begin
        starved_q <= 1'b1;
      end
    end

    // Once per starvation
    assert property (@(posedge clk) disable iff (!rst_n) wdog_kill_expire[i] |-> !starved_q)
    else $error("pl_watchdog_checker: watchdog %0d expired twice without a heartbeat", i);

    // A disabled watchdog never expires and is clear
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        cfg.watchdog_timeout[i]
    ) == '0 |-> !wdog_kill_expire[i] && wdog_kill_clear[i])
    else $error("pl_watchdog_checker: disabled watchdog %0d not quiet", i);

    // The cause holds from the expiry until the next heartbeat
    assert property (@(posedge clk) disable iff (!rst_n) wdog_kill_expire[i] |-> !wdog_kill_clear[i])
    else $error("pl_watchdog_checker: watchdog %0d clear while expiring", i);

    assert property (@(posedge clk) disable iff (!rst_n)
        !wdog_kill_clear[i] && !wdog_heartbeat[i] && cfg.watchdog_timeout[i] != '0
        |=> !wdog_kill_clear[i])
    else $error("pl_watchdog_checker: watchdog %0d cleared without a heartbeat", i);
  end

endmodule
