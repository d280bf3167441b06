// Configuration registers

module pl_reg_config
  import pl_pkg::*;
  import pl_control_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             write_apply,
    input  pl_reg_decode_t                   write_decode,
    input  logic           [AXIL_DATA_W-1:0] write_data,
    output pl_cfg_t                          cfg,
    output logic                             epoch_written
);

  localparam int unsigned WORD_W = AXIL_DATA_W;
  localparam int unsigned ACTION_WORD1_W = NUM_SCOPES - WORD_W;

  pl_session_mode_e [NUM_SESSIONS-1:0] session_mode_q;
  logic [NUM_PORTS-1:0][WEIGHT_W-1:0] port_weight_q;
  logic [NUM_PORTS-1:0][RATE_W-1:0] port_rate_q;
  logic [NUM_PORTS-1:0][DEPTH_W-1:0] port_depth_q;
  logic [NUM_PORTS-1:0][RATE_W-1:0] port_cancel_rate_q;
  logic [NUM_PORTS-1:0][DEPTH_W-1:0] port_cancel_depth_q;
  logic [NUM_PORTS-1:0][HANDLE_W:0] port_quota_q;
  logic [NUM_ACCOUNTS-1:0][NOTIONAL_W-1:0] account_buy_limit_q;
  logic [NUM_ACCOUNTS-1:0][NOTIONAL_W-1:0] account_sell_limit_q;
  logic [NUM_ACCOUNTS-1:0][NOTIONAL_W-1:0] account_max_notional_q;
  logic [NUM_ACCOUNTS-1:0][QTY_W-1:0] account_max_qty_q;
  logic [NUM_ACCOUNTS-1:0][RATE_W-1:0] account_rate_q;
  logic [NUM_ACCOUNTS-1:0][DEPTH_W-1:0] account_depth_q;
  logic [NUM_ACCOUNTS-1:0][TENANT_W-1:0] account_tenant_q;
  logic [NUM_SCOPES-1:0] kill_action_q;
  logic [NUM_WATCHDOGS-1:0][TIMEOUT_W-1:0] watchdog_timeout_q;
  logic [TIMEOUT_W-1:0] echo_timeout_q;
  logic [TIMEOUT_W-1:0] ack_timeout_q;
  logic [TIMEOUT_W-1:0] walk_timeout_q;
  logic [TIMEOUT_W-1:0] reset_window_q;
  logic [EPOCH_W-1:0] epoch_q;
  logic epoch_written_q;
  logic [NUM_ACCOUNTS-1:0] smp_accounts_q;
  logic [31:0] scrub_interval_q;

  logic [WORD_W-1:0] data;
  logic write_single;

  assign data = write_data;
  assign write_single = write_apply && write_decode.index == '0;

  // Store the timeouts and reset window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_window_q <= '0;
    end else if (write_single && write_decode.select == SEL_RESET_WINDOW) begin
      reset_window_q <= data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      echo_timeout_q <= '0;
    end else if (write_single && write_decode.select == SEL_ECHO_TIMEOUT) begin
      echo_timeout_q <= data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_timeout_q <= '0;
    end else if (write_single && write_decode.select == SEL_ACK_TIMEOUT) begin
      ack_timeout_q <= data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_timeout_q <= '0;
    end else if (write_single && write_decode.select == SEL_WALK_TIMEOUT) begin
      walk_timeout_q <= data;
    end
  end

  // Store the token epoch. The register file refuses a second write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q         <= '0;
      epoch_written_q <= 1'b0;
    end else if (write_single && write_decode.select == SEL_EPOCH) begin
      epoch_q         <= data[EPOCH_W-1:0];
      epoch_written_q <= 1'b1;
    end
  end

  // Store the self-match participation bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smp_accounts_q <= '0;
    end else if (write_single && write_decode.select == SEL_SMP_ACCOUNTS) begin
      smp_accounts_q <= data[NUM_ACCOUNTS-1:0];
    end
  end

  // Store the scrub interval, reset to its default
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_interval_q <= SCRUB_INTERVAL_RESET;
    end else if (write_single && write_decode.select == SEL_SCRUB_INTERVAL) begin
      scrub_interval_q <= data;
    end
  end

  // Store session modes, reset to inhibited
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_session
    logic enable;
    assign enable = write_apply && write_decode.select == SEL_SESSION_MODE
        && write_decode.index == 5'(s);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        session_mode_q[s] <= MODE_INHIBITED;
      end else if (enable) begin
        session_mode_q[s] <= pl_session_mode_e'(data[1:0]);
      end
    end
  end

  // Store kill actions in two words
  for (genvar w = 0; w < 2; w++) begin : g_action
    localparam int unsigned LSB = w * WORD_W;
    localparam int unsigned WIDTH = (w == 0) ? WORD_W : ACTION_WORD1_W;
    logic enable;
    assign enable = write_apply && write_decode.select == SEL_KILL_ACTION
        && write_decode.index == 5'(w);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        kill_action_q[LSB+:WIDTH] <= '0;
      end else if (enable) begin
        kill_action_q[LSB+:WIDTH] <= data[WIDTH-1:0];
      end
    end
  end

  // Store watchdog timeouts
  for (genvar i = 0; i < NUM_WATCHDOGS; i++) begin : g_watchdog
    logic enable;
    assign enable = write_apply && write_decode.select == SEL_WATCHDOG
        && write_decode.index == 5'(i);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        watchdog_timeout_q[i] <= '0;
      end else if (enable) begin
        watchdog_timeout_q[i] <= data;
      end
    end
  end

  // Store the port blocks
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [PORT_WORDS-1:0] enable;
    for (genvar w = 0; w < PORT_WORDS; w++) begin : g_word
      assign enable[w] = write_apply && write_decode.select == SEL_PORT
          && write_decode.index == 5'(p) && write_decode.word == 4'(w);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_weight_q[p] <= '0;
      end else if (enable[PORT_WEIGHT]) begin
        port_weight_q[p] <= WEIGHT_W'(data);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_rate_q[p] <= '0;
      end else if (enable[PORT_RATE]) begin
        port_rate_q[p] <= RATE_W'(data);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_depth_q[p] <= '0;
      end else if (enable[PORT_DEPTH]) begin
        port_depth_q[p] <= DEPTH_W'(data);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_cancel_rate_q[p] <= '0;
      end else if (enable[PORT_CANCEL_RATE]) begin
        port_cancel_rate_q[p] <= RATE_W'(data);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_cancel_depth_q[p] <= '0;
      end else if (enable[PORT_CANCEL_DEPTH]) begin
        port_cancel_depth_q[p] <= DEPTH_W'(data);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_quota_q[p] <= '0;
      end else if (enable[PORT_QUOTA]) begin
        port_quota_q[p] <= (HANDLE_W + 1)'(data);
      end
    end
  end

  // Store the account blocks
  for (genvar a = 0; a < NUM_ACCOUNTS; a++) begin : g_account
    logic [ACCOUNT_TENANT:0] enable;
    for (genvar w = 0; w <= ACCOUNT_TENANT; w++) begin : g_word
      assign enable[w] = write_apply && write_decode.select == SEL_ACCOUNT
          && write_decode.index == 5'(a) && write_decode.word == 4'(w);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        account_buy_limit_q[a] <= '0;
      end else if (enable[ACCOUNT_BUY_LO]) begin
        account_buy_limit_q[a][0+:WORD_W] <= data;
      end else if (enable[ACCOUNT_BUY_HI]) begin
        account_buy_limit_q[a][WORD_W+:WORD_W] <= data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        account_sell_limit_q[a] <= '0;
      end else if (enable[ACCOUNT_SELL_LO]) begin
        account_sell_limit_q[a][0+:WORD_W] <= data;
      end else if (enable[ACCOUNT_SELL_HI]) begin
        account_sell_limit_q[a][WORD_W+:WORD_W] <= data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        account_max_notional_q[a] <= '0;
      end else if (enable[ACCOUNT_NOTIONAL_LO]) begin
        account_max_notional_q[a][0+:WORD_W] <= data;
      end else if (enable[ACCOUNT_NOTIONAL_HI]) begin
        account_max_notional_q[a][WORD_W+:WORD_W] <= data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        account_max_qty_q[a] <= '0;
      end else if (enable[ACCOUNT_MAX_QTY]) begin
        account_max_qty_q[a] <= data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        account_rate_q[a] <= '0;
      end else if (enable[ACCOUNT_RATE]) begin
        account_rate_q[a] <= RATE_W'(data);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        account_depth_q[a] <= '0;
      end else if (enable[ACCOUNT_DEPTH]) begin
        account_depth_q[a] <= DEPTH_W'(data);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        account_tenant_q[a] <= '0;
      end else if (enable[ACCOUNT_TENANT]) begin
        account_tenant_q[a] <= TENANT_W'(data);
      end
    end
  end

  // Drive the configuration out
  assign cfg.session_mode = session_mode_q;
  assign cfg.port_weight = port_weight_q;
  assign cfg.port_rate = port_rate_q;
  assign cfg.port_depth = port_depth_q;
  assign cfg.port_cancel_rate = port_cancel_rate_q;
  assign cfg.port_cancel_depth = port_cancel_depth_q;
  assign cfg.port_quota = port_quota_q;
  assign cfg.account_buy_limit = account_buy_limit_q;
  assign cfg.account_sell_limit = account_sell_limit_q;
  assign cfg.account_max_notional = account_max_notional_q;
  assign cfg.account_max_qty = account_max_qty_q;
  assign cfg.account_rate = account_rate_q;
  assign cfg.account_depth = account_depth_q;
  assign cfg.account_tenant = account_tenant_q;
  assign cfg.kill_action = kill_action_q;
  assign cfg.watchdog_timeout = watchdog_timeout_q;
  assign cfg.echo_timeout = echo_timeout_q;
  assign cfg.ack_timeout = ack_timeout_q;
  assign cfg.walk_timeout = walk_timeout_q;
  assign cfg.reset_window = reset_window_q;
  assign cfg.epoch = epoch_q;
  assign cfg.smp_accounts = smp_accounts_q;
  assign cfg.scrub_interval = scrub_interval_q;
  assign epoch_written = epoch_written_q;

endmodule
