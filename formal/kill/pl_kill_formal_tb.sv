// Two-key reset proof properties in simulation

module pl_kill_formal_tb;
  import pl_pkg::*;

  localparam int CYCLES = 20000;
  localparam int NUM_PICKS = 6;
  localparam logic [SCOPE_W-1:0] SCOPE_PICKS[NUM_PICKS] = '{0, 3, 17, 48, 51, 52};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  pl_cfg_t cfg = '0;
  logic [1:0] trip_valid = '0;
  logic [1:0][5:0] trip_scope = '0;
  logic [1:0] key_valid = '0;
  logic [1:0][31:0] key = '0;
  logic arm_valid = 1'b0;
  logic [SCOPE_W-1:0] arm_scope = '0;
  logic [NUM_SESSIONS-1:0] echo_valid = '0;
  pl_trip_t [NUM_SESSIONS-1:0] echo_trip = '0;
  logic [NUM_SESSIONS-1:0] echo_clear = '1;
  logic [NUM_LANES-1:0] lane_valid = '0;
  pl_trip_t [NUM_LANES-1:0] lane_trip = '0;
  logic mem_valid = 1'b0;
  pl_trip_t mem_trip = '0;
  logic mem_held = 1'b0;
  int memory_refusals;
  logic [NUM_WATCHDOGS-1:0] wdog_expire = '0;
  logic [NUM_WATCHDOGS-1:0] wdog_clear = '1;
  int resets;
  int arms;
  int walk_refusals;
  int resets_after_walk;

  always #1 clk = ~clk;

  pl_kill_formal u_formal (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tod                 ('0),
      .init_done           (1'b1),
      .cfg                 (cfg),
      .reg_kill_trip_valid (trip_valid),
      .reg_kill_trip_scope (trip_scope),
      .reg_kill_key_valid  (key_valid),
      .reg_kill_key        (key),
      .reg_kill_arm_valid  (arm_valid),
      .reg_kill_arm_scope  (arm_scope),
      .echo_kill_trip_valid(echo_valid),
      .echo_kill_trip      (echo_trip),
      .echo_kill_clear     (echo_clear),
      .lane_kill_trip_valid(lane_valid),
      .lane_kill_trip      (lane_trip),
      .mem_kill_trip_valid (mem_valid),
      .mem_kill_trip       (mem_trip),
      .mem_kill_held       (mem_held),
      .wdog_kill_expire    (wdog_expire),
      .wdog_kill_clear     (wdog_clear),
      .reg_kill_ring_read  (1'b0),
      .reg_kill_ring_select('0)
  );

  // Pick a scope from a few, so that keys often pair
  function automatic logic [SCOPE_W-1:0] pick_scope();
    return SCOPE_PICKS[$urandom_range(NUM_PICKS-1)];
  endfunction

  // Drive random requests after every rising edge, keys mostly with the current nonce
  task automatic drive();
    logic [NONCE_W-1:0] nonce;
    nonce = u_formal.nonce;
    for (int p = 0; p < 2; p++) begin
      trip_valid[p] = $urandom_range(99) < 2;
      trip_scope[p] = $urandom_range(99) < 5 ? 6'($urandom_range(63)) : pick_scope();
      key_valid[p] = $urandom_range(99) < 30;
      key[p] = {8'(pick_scope()), $urandom_range(99) < 85 ? nonce : NONCE_W'($urandom)};
    end
    arm_valid = $urandom_range(99) < 20;
    arm_scope = pick_scope();
    echo_valid = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_valid[lane] = $urandom_range(199) == 0;
      lane_trip[lane].scope = pick_scope();
    end
    wdog_expire = '0;
    if ($urandom_range(299) == 0) begin
      wdog_expire[$urandom_range(NUM_WATCHDOGS-1)] = 1'b1;
    end
    if ($urandom_range(299) == 0) begin
      echo_valid[$urandom_range(NUM_SESSIONS-1)] = 1'b1;
    end
    mem_valid = $urandom_range(399) == 0;
    mem_trip.scope = SCOPE_W'(52);
    mem_trip.cause = CAUSE_MEMORY_ERROR;
    if (mem_valid) begin
      mem_held = 1'b1;
    end else if ($urandom_range(99) < 2) begin
      mem_held = 1'b0;
    end
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      echo_trip[s].scope = SCOPE_W'(48 + s);
    end
    if ($urandom_range(49) == 0) begin
      echo_clear = 4'($urandom);
      wdog_clear = ~(NUM_WATCHDOGS'(1) << $urandom_range(NUM_WATCHDOGS - 1));
    end
    if ($urandom_range(999) == 0) begin
      cfg.reset_window = $urandom_range(6);
    end
    if ($urandom_range(499) == 0) begin
      cfg.kill_action  = {$urandom, $urandom};
      cfg.walk_timeout = $urandom_range(12);
    end
  endtask

  initial begin
    $display("pl_kill_formal_tb: %0d cycles of random keys, trips and arms", CYCLES);
    cfg.reset_window = 3;
    cfg.kill_action  = {$urandom, $urandom};
    @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #0.5;
      drive();
      if (cycle % 5000 == 4999) begin
        $display("pl_kill_formal_tb: cycle %0d, %0d resets, %0d arms, %0d refused for a walk",
                 cycle + 1, resets, arms, walk_refusals);
      end
    end
    if (resets == 0 || arms == 0 || walk_refusals == 0 || resets_after_walk == 0 ||
        memory_refusals == 0) begin
      $error({"pl_kill_formal_tb: a reset, an arm, a walk refusal, a reset after a walk or a ",
              "refusal for a memory error was not reached"});
    end
    $display(
        "pl_kill_formal_tb: done, %0d resets (%0d after a walk), %0d arms, %0d refused for a walk",
        resets, resets_after_walk, arms, walk_refusals);
    $display("pl_kill_formal_tb: %0d global resets refused for a memory error", memory_refusals);
    $finish;
  end

  // Count the transitions the properties look at
  always @(posedge clk) begin
    if (u_formal.past_valid) begin
      resets <= resets + int'(u_formal.any_reset);
      arms <= arms + int'(|u_formal.became_armed);
      resets_after_walk <= resets_after_walk +
          int'(|(u_formal.left_tripped & u_formal.walked_seen));
    end
    if (rst_n) begin
      walk_refusals <= walk_refusals + int'(u_formal.pair &&
          u_formal.model_state[u_formal.pair_scope] == 2'd1 &&
          u_formal.clear_now[u_formal.pair_scope] && u_formal.model_walked[u_formal.pair_scope] &&
          !u_formal.trip_any);
      memory_refusals <= memory_refusals + int'(u_formal.pair && u_formal.pair_scope == 52 &&
          u_formal.model_state[52] == 2'd1 && u_formal.clear_q[52] && mem_held &&
          !u_formal.trip_any);
    end
  end

endmodule
