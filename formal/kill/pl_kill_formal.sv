// Two-key reset proof in the kill controller

module pl_kill_formal
  import pl_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic     [        TOD_W-1:0]       tod,
    input logic                               init_done,
    input pl_cfg_t                            cfg,
    input logic     [              1:0]       reg_kill_trip_valid,
    input logic     [              1:0][ 5:0] reg_kill_trip_scope,
    input logic     [              1:0]       reg_kill_key_valid,
    input logic     [              1:0][31:0] reg_kill_key,
    input logic                               reg_kill_arm_valid,
    input logic     [      SCOPE_W-1:0]       reg_kill_arm_scope,
    input logic     [ NUM_SESSIONS-1:0]       echo_kill_trip_valid,
    input pl_trip_t [ NUM_SESSIONS-1:0]       echo_kill_trip,
    input logic     [ NUM_SESSIONS-1:0]       echo_kill_clear,
    input logic     [NUM_LANES-1:0]           lane_kill_trip_valid,
    input pl_trip_t [NUM_LANES-1:0]           lane_kill_trip,
    input logic                               mem_kill_trip_valid,
    input pl_trip_t                           mem_kill_trip,
    input logic                               mem_kill_held,
    input logic     [NUM_WATCHDOGS-1:0]       wdog_kill_expire,
    input logic     [NUM_WATCHDOGS-1:0]       wdog_kill_clear,
    input logic                               reg_kill_ring_read,
    input logic     [              7:0]       reg_kill_ring_select
);

  localparam int unsigned NUM_KEYS = 2;
  localparam int unsigned KEY_SCOPE_LSB = 24;
  localparam int unsigned AGE_W = TIMEOUT_W + 1;
  localparam logic [1:0] ARMED = 2'd0;
  localparam logic [1:0] TRIPPED = 2'd1;
  localparam logic [1:0] CANCEL_ONLY = 2'd2;

  pl_kill_state_t                                 kill_state;
  logic           [  NUM_SCOPES-1:0][        1:0] scope_state;
  logic           [     NONCE_W-1:0]              nonce;
  pl_event_t                                      ring_record;
  logic           [            31:0]              ring_count;
  logic           [NUM_SESSIONS-1:0]              session_inhibit;

  // Requests decoded to scopes, then registered like the controller's cause stage
  logic           [  NUM_SCOPES-1:0]              trip_in;
  logic           [  NUM_SCOPES-1:0]              clear_in;
  logic           [  NUM_SCOPES-1:0]              trip_q;
  logic           [  NUM_SCOPES-1:0]              clear_q;
  logic           [  NUM_SCOPES-1:0]              clear_now;
  logic           [    NUM_KEYS-1:0]              key_valid_q;
  logic           [    NUM_KEYS-1:0][       31:0] key_q;
  logic                                           arm_valid_q;
  logic           [     SCOPE_W-1:0]              arm_scope_q;

  // Reference model of keys, nonce and scope states
  logic           [     NONCE_W-1:0]              model_nonce;
  logic           [  NUM_SCOPES-1:0][        1:0] model_state;
  logic           [    NUM_KEYS-1:0]              held_valid;
  logic           [    NUM_KEYS-1:0][        7:0] held_scope;
  logic           [    NUM_KEYS-1:0][  AGE_W-1:0] held_age;
  logic           [    NUM_KEYS-1:0]              key_now;
  logic           [    NUM_KEYS-1:0][        7:0] key_scope;
  logic           [    NUM_KEYS-1:0]              held_live;
  logic           [    NUM_KEYS-1:0]              key_present;
  logic           [    NUM_KEYS-1:0][        7:0] key_present_scope;
  logic                                           trip_any;
  logic                                           pair;
  logic           [     SCOPE_W-1:0]              pair_scope;
  logic                                           expect_reset;
  logic           [  NUM_SCOPES-1:0]              arm_hit;

  // Walked scopes: cancel-on-kill trips since the walk last ended. The walk's end is a free
  // event taken from the walk itself, which this proof does not cover, but a join in the
  // cycle of that end still enters the set.
  logic                                           walk_end;
  logic           [  NUM_SCOPES-1:0]              model_walked;
  logic           [  NUM_SCOPES-1:0]              walked_seen;

  // Key history kept without the pair rule, for the properties
  logic           [    NUM_KEYS-1:0]              last_valid;
  logic           [    NUM_KEYS-1:0][        7:0] last_scope;
  logic           [    NUM_KEYS-1:0][NONCE_W-1:0] last_nonce;
  logic           [    NUM_KEYS-1:0][  AGE_W-1:0] last_age;
  logic           [  NUM_SCOPES-1:0]              keys_ok;

  // Previous cycle, for transitions
  logic           [  NUM_SCOPES-1:0][        1:0] past_state;
  logic           [     NONCE_W-1:0]              past_nonce;
  logic           [  NUM_SCOPES-1:0]              past_trip;
  logic           [  NUM_SCOPES-1:0]              past_clear;
  logic           [  NUM_SCOPES-1:0]              past_keys_ok;
  logic           [  NUM_SCOPES-1:0]              past_arm;
  logic                                           past_trip_any;
  logic                                           past_pair;
  logic           [  NUM_SCOPES-1:0]              past_same_cycle_pair;
  logic           [  NUM_SCOPES-1:0]              past_walked;
  logic           [  NUM_SCOPES-1:0]              left_tripped;
  logic           [  NUM_SCOPES-1:0]              became_armed;
  logic                                           any_reset;
  logic           [  NUM_SCOPES-1:0]              same_cycle_pair;

  pl_kill u_kill (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tod                 (tod),
      .init_done           (init_done),
      .cfg                 (cfg),
      .reg_kill_trip_valid (reg_kill_trip_valid),
      .reg_kill_trip_scope (reg_kill_trip_scope),
      .reg_kill_key_valid  (reg_kill_key_valid),
      .reg_kill_key        (reg_kill_key),
      .reg_kill_arm_valid  (reg_kill_arm_valid),
      .reg_kill_arm_scope  (reg_kill_arm_scope),
      .echo_kill_trip_valid(echo_kill_trip_valid),
      .echo_kill_trip      (echo_kill_trip),
      .echo_kill_clear     (echo_kill_clear),
      .lane_kill_trip_valid(lane_kill_trip_valid),
      .lane_kill_trip      (lane_kill_trip),
      .mem_kill_trip_valid (mem_kill_trip_valid),
      .mem_kill_trip       (mem_kill_trip),
      .mem_kill_held       (mem_kill_held),
      .wdog_kill_expire    (wdog_kill_expire),
      .wdog_kill_clear     (wdog_kill_clear),
      .kill_state          (kill_state),
      .kill_reg_scope_state(scope_state),
      .kill_reg_nonce      (nonce),
      .reg_kill_ring_read  (reg_kill_ring_read),
      .reg_kill_ring_select(reg_kill_ring_select),
      .kill_reg_ring_record(ring_record),
      .kill_reg_ring_count (ring_count),
      .kill_reg_ring_lost  (),
      .kill_reg_ring_overflow(),
      .lane_kill_handle_count('0),
      .egr_kill_unwind_idle(1'b1),
      .kill_lane_walk_valid(),
      .kill_lane_walk_handle(),
      .lane_kill_walk_ready(1'b1),
      .kill_lane_walked    (),
      .lane_kill_walk_done (1'b0),
      .lane_kill_walk_left (1'b0),
      .lane_kill_walk_sent (1'b0),
      .lane_kill_walk_session('0),
      .egr_kill_gate_done  ('0),
      .kill_reg_walk_active(),
      .session_inhibit     (session_inhibit)
  );

  // Start in reset, then stay out of it
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assume property (@(posedge clk) started == rst_n);

  // Map trips and cause levels to scopes as the scope tables give them
  always_comb begin
    trip_in  = '0;
    clear_in = '1;
    for (int unsigned p = 0; p < NUM_KEYS; p++) begin
      if (reg_kill_trip_valid[p] && reg_kill_trip_scope[p] < SCOPE_W'(NUM_SCOPES)) begin
        trip_in[reg_kill_trip_scope[p]] = 1'b1;
      end
    end
    for (int unsigned s = 0; s < NUM_SESSIONS; s++) begin
      if (echo_kill_trip_valid[s] && echo_kill_trip[s].scope < SCOPE_W'(NUM_SCOPES)) begin
        trip_in[echo_kill_trip[s].scope] = 1'b1;
      end
      if (!echo_kill_clear[s]) begin
        clear_in[48+s] = 1'b0;
      end
    end
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_kill_trip_valid[lane] && lane_kill_trip[lane].scope < SCOPE_W'(NUM_SCOPES)) begin
        trip_in[lane_kill_trip[lane].scope] = 1'b1;
      end
    end
    if (mem_kill_trip_valid && mem_kill_trip.scope < SCOPE_W'(NUM_SCOPES)) begin
      trip_in[mem_kill_trip.scope] = 1'b1;
    end
    for (int unsigned w = 0; w < 16; w++) begin
      trip_in[w]  = trip_in[w] | wdog_kill_expire[w];
      clear_in[w] = clear_in[w] & wdog_kill_clear[w];
    end
    for (int unsigned s = 0; s < NUM_SESSIONS; s++) begin
      trip_in[48+s]  = trip_in[48+s] | wdog_kill_expire[19+s];
      clear_in[48+s] = clear_in[48+s] & wdog_kill_clear[19+s];
    end
    trip_in[52] = trip_in[52] | wdog_kill_expire[16] | wdog_kill_expire[17] |
        wdog_kill_expire[18] | wdog_kill_expire[23];
    clear_in[52] = clear_in[52] & wdog_kill_clear[16] & wdog_kill_clear[17] &
        wdog_kill_clear[18] & wdog_kill_clear[23];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trip_q      <= '0;
      clear_q     <= '1;
      key_valid_q <= '0;
      arm_valid_q <= 1'b0;
    end else begin
      trip_q      <= trip_in;
      clear_q     <= clear_in;
      key_valid_q <= reg_kill_key_valid;
      arm_valid_q <= reg_kill_arm_valid;
    end
  end

  always_ff @(posedge clk) begin
    key_q       <= reg_kill_key;
    arm_scope_q <= reg_kill_arm_scope;
  end

  assign trip_any = |trip_q;

  // The memory error record is itself a register, so it holds global's cause in its own cycle
  always_comb begin
    clear_now = clear_q;
    clear_now[52] = clear_q[52] && !mem_kill_held;
  end

  // Keys that carry the nonce of their cycle and name a scope
  for (genvar p = 0; p < NUM_KEYS; p++) begin : g_key
    assign key_scope[p] = key_q[p][KEY_SCOPE_LSB+:8];
    assign key_now[p] = key_valid_q[p] && key_q[p][NONCE_W-1:0] == model_nonce &&
        key_scope[p] < 8'(NUM_SCOPES);
    assign held_live[p] = held_valid[p] && held_age[p] <= AGE_W'(cfg.reset_window);
    assign key_present[p] = key_now[p] || held_live[p];
    assign key_present_scope[p] = key_now[p] ? key_scope[p] : held_scope[p];
  end

  // The second key completes a pair, which is then used up whatever the outcome
  assign pair = (|key_now) && (&key_present) && key_present_scope[0] == key_present_scope[1];
  assign pair_scope = SCOPE_W'(key_present_scope[0]);
  assign expect_reset = pair && model_state[pair_scope] == TRIPPED && clear_now[pair_scope] &&
      !model_walked[pair_scope] && !trip_any;

  // A cancel-on-kill trip always joins the walked set, and the walk's end clears the rest
  assign walk_end = u_kill.u_walk.finish;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_walked <= '0;
      walked_seen  <= '0;
    end else begin
      model_walked <= (walk_end ? '0 : model_walked) | (trip_q & cfg.kill_action);
      walked_seen  <= walked_seen | model_walked;
    end
  end

  for (genvar p = 0; p < NUM_KEYS; p++) begin : g_held
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_valid[p] <= 1'b0;
        held_scope[p] <= '0;
        held_age[p]   <= '0;
      end else begin
        held_valid[p] <= key_present[p] && !pair && !trip_any;
        if (key_now[p]) begin
          held_scope[p] <= key_scope[p];
          held_age[p]   <= AGE_W'(1);
        end else if (held_age[p] != '1) begin
          held_age[p] <= held_age[p] + 1'b1;
        end
      end
    end
  end

  // Nonce and scope states
  always_comb begin
    arm_hit = '0;
    if (arm_valid_q && arm_scope_q < SCOPE_W'(NUM_SCOPES)) begin
      arm_hit[arm_scope_q] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_nonce <= '0;
      model_state <= '0;
    end else begin
      if (trip_any || expect_reset) begin
        model_nonce <= model_nonce + 1'b1;
      end
      for (int unsigned i = 0; i < NUM_SCOPES; i++) begin
        if (trip_q[i]) begin
          model_state[i] <= TRIPPED;
        end else if (expect_reset && pair_scope == SCOPE_W'(i)) begin
          model_state[i] <= CANCEL_ONLY;
        end else if (arm_hit[i] && model_state[i] == CANCEL_ONLY) begin
          model_state[i] <= ARMED;
        end
      end
    end
  end

  // Last current key of each port, kept until replaced
  for (genvar p = 0; p < NUM_KEYS; p++) begin : g_last
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_valid[p] <= 1'b0;
        last_scope[p] <= '0;
        last_nonce[p] <= '0;
        last_age[p]   <= '0;
      end else if (key_now[p]) begin
        last_valid[p] <= 1'b1;
        last_scope[p] <= key_scope[p];
        last_nonce[p] <= model_nonce;
        last_age[p]   <= AGE_W'(1);
      end else if (last_age[p] != '1) begin
        last_age[p] <= last_age[p] + 1'b1;
      end
    end
  end

  // Both ports keyed scope i with the current nonce inside the window, one of them now
  for (genvar i = 0; i < NUM_SCOPES; i++) begin : g_keys_ok
    logic [NUM_KEYS-1:0] port_ok;

    for (genvar p = 0; p < NUM_KEYS; p++) begin : g_port
      assign port_ok[p] = key_now[p] ? key_scope[p] == 8'(i) :
          last_valid[p] && last_scope[p] == 8'(i) && last_nonce[p] == model_nonce &&
          last_age[p] <= AGE_W'(cfg.reset_window);
    end

    assign keys_ok[i] = (&port_ok) && (|key_now);
    assign same_cycle_pair[i] = (&key_now) && key_scope[0] == 8'(i) && key_scope[1] == 8'(i);
  end

  // Register the previous cycle
  logic past_valid = 1'b0;

  always_ff @(posedge clk) begin
    past_valid           <= rst_n;
    past_state           <= scope_state;
    past_nonce           <= nonce;
    past_trip            <= trip_q;
    past_clear           <= clear_now;
    past_keys_ok         <= keys_ok;
    past_arm             <= arm_hit;
    past_trip_any        <= trip_any;
    past_pair            <= pair;
    past_same_cycle_pair <= same_cycle_pair;
    past_walked          <= model_walked;
  end

  for (genvar i = 0; i < NUM_SCOPES; i++) begin : g_move
    assign left_tripped[i] = past_state[i] == TRIPPED && scope_state[i] != TRIPPED;
    assign became_armed[i] = past_state[i] != ARMED && scope_state[i] == ARMED;
  end

  assign any_reset = |left_tripped;

  // Invariants that make the proof inductive: the cause stage and held keys match the model
  for (genvar p = 0; p < NUM_KEYS; p++) begin : g_invariant
    inv_key_stage :
    assert property (@(posedge clk) !rst_n || (u_kill.key_valid_s1[p] == key_valid_q[p] &&
        (!key_valid_q[p] || u_kill.key_s1[p] == key_q[p])));

    inv_held_key :
    assert property (@(posedge clk) !rst_n || (u_kill.u_reset.held_valid_q[p] == held_valid[p] &&
        (!held_valid[p] || (u_kill.u_reset.held_scope_q[p] == held_scope[p] &&
        AGE_W'(u_kill.u_reset.held_age_q[p]) + 1'b1 == held_age[p]))));

    inv_last_key :
    assert property (@(posedge clk) !rst_n || !held_valid[p] || (last_valid[p] &&
        last_scope[p] == held_scope[p] && last_nonce[p] == model_nonce &&
        last_age[p] == held_age[p]));
  end

  inv_walked :
  assert property (@(posedge clk) !rst_n || u_kill.u_walk.walked_q == model_walked);

  for (genvar i = 0; i < NUM_SCOPES; i++) begin : g_state_code
    inv_state_code :
    assert property (@(posedge clk) !rst_n || model_state[i] != 2'd3);
  end

  inv_cause_stage :
  assert property (@(posedge clk) !rst_n || (u_kill.trip_hit_s1 == trip_q &&
      u_kill.cause_clear_s1 == clear_now && u_kill.arm_valid_s1 == arm_valid_q &&
      (!arm_valid_q || u_kill.arm_scope_s1 == arm_scope_q)));

  // Controller agrees with the model
  ast_state_model :
  assert property (@(posedge clk) !rst_n || scope_state == model_state);

  ast_nonce_model :
  assert property (@(posedge clk) !rst_n || nonce == model_nonce);

  // A scope leaves TRIPPED only for CANCEL_ONLY, by two current keys in the window
  for (genvar i = 0; i < NUM_SCOPES; i++) begin : g_scope
    ast_leave_tripped :
    assert property (@(posedge clk) !past_valid || !left_tripped[i] ||
        (scope_state[i] == CANCEL_ONLY && past_keys_ok[i] && past_clear[i] && !past_trip_any));

    // A scope in the walked set stays TRIPPED while the walk runs
    ast_walk_refused :
    assert property (@(posedge clk) !past_valid || !past_walked[i] ||
        !(past_state[i] == TRIPPED && scope_state[i] != TRIPPED));

    // ARM moves only CANCEL_ONLY to ARMED, and always does without a trip
    ast_arm_only :
    assert property (@(posedge clk) !past_valid || !became_armed[i] ||
        (past_state[i] == CANCEL_ONLY && past_arm[i] && !past_trip[i]));

    ast_arm_applied :
    assert property (@(posedge clk) !past_valid || !(past_state[i] == CANCEL_ONLY && past_arm[i] &&
        !past_trip[i]) || scope_state[i] == ARMED);

    // Two matching keys in one cycle on a tripped, cleared scope reset it
    ast_pair_resets :
    assert property (@(posedge clk) !past_valid || !(past_same_cycle_pair[i] &&
        past_state[i] == TRIPPED && past_clear[i] && !past_walked[i] && !past_trip_any) ||
        scope_state[i] == CANCEL_ONLY);

    cov_leave_tripped :
    cover property (@(posedge clk) past_valid && left_tripped[i]);

    cov_armed :
    cover property (@(posedge clk) past_valid && became_armed[i]);
  end

  // A reset moves exactly one scope, and never in a trip cycle
  ast_one_scope :
  assert property (@(posedge clk) !past_valid || (left_tripped & (left_tripped - 1'b1)) == '0);

  ast_trip_wins :
  assert property (@(posedge clk) !past_valid || !past_trip_any || !any_reset);

  // The nonce steps by one on every trip and reset, and only then
  ast_nonce_step :
  assert property (@(posedge clk) !past_valid ||
      nonce == past_nonce + NONCE_W'(past_trip_any || any_reset));

  // Antecedents are reached
  cov_trip_and_pair :
  cover property (@(posedge clk) past_valid && past_trip_any && past_pair);

  cov_reset_in_window :
  cover property (@(posedge clk) past_valid && any_reset && !(|past_same_cycle_pair) &&
      cfg.reset_window > 2);

  cov_same_cycle_pair :
  cover property (@(posedge clk) past_valid && |past_same_cycle_pair && any_reset);

  cov_refused_walked :
  cover property (@(posedge clk) rst_n && pair && model_state[pair_scope] == TRIPPED &&
      clear_now[pair_scope] && model_walked[pair_scope] && !trip_any);

  cov_reset_after_walk :
  cover property (@(posedge clk) past_valid && |(left_tripped & walked_seen));

  cov_refused_not_clear :
  cover property (@(posedge clk) rst_n && pair && model_state[pair_scope] == TRIPPED &&
      !clear_q[pair_scope] && !trip_any);

  cov_refused_memory_error :
  cover property (@(posedge clk) rst_n && pair && pair_scope == SCOPE_W'(52) &&
      model_state[52] == TRIPPED && clear_q[52] && mem_kill_held && !trip_any);

  cov_reset_after_memory_error :
  cover property (@(posedge clk) past_valid && left_tripped[52] && !mem_kill_held &&
      $past(mem_kill_held, 2));

endmodule
