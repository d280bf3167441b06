// Two-key scope reset

module pl_kill_reset
  import pl_pkg::*;
  import pl_control_pkg::*;
#(
    localparam int unsigned KEY_SCOPE_W = 8
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic [        TIMEOUT_W-1:0]                  reset_window,
    input  logic [NUM_CONTROL_PORTS-1:0]                  key_valid,
    input  logic [NUM_CONTROL_PORTS-1:0][KEY_SCOPE_W-1:0] key_scope,
    input  logic [NUM_CONTROL_PORTS-1:0][    NONCE_W-1:0] key_nonce,
    input  logic                                          trip_any,
    input  logic [       NUM_SCOPES-1:0]                  scope_tripped,
    input  logic [       NUM_SCOPES-1:0]                  scope_cause_clear,
    input  logic [       NUM_SCOPES-1:0]                  scope_walked,
    output logic [          NONCE_W-1:0]                  nonce,
    output logic                                          reset_valid,
    output logic [          SCOPE_W-1:0]                  reset_scope
);

  logic [NONCE_W-1:0] nonce_q;
  logic [NUM_CONTROL_PORTS-1:0] held_valid_q;
  logic [NUM_CONTROL_PORTS-1:0][KEY_SCOPE_W-1:0] held_scope_q;
  logic [NUM_CONTROL_PORTS-1:0][TIMEOUT_W-1:0] held_age_q;

  // Scope flags padded to every value of a scope number
  localparam int unsigned SCOPE_SLOTS = 2 ** SCOPE_W;

  logic [SCOPE_SLOTS-1:0] tripped_slots;
  logic [SCOPE_SLOTS-1:0] clear_slots;
  logic [SCOPE_SLOTS-1:0] walked_slots;

  logic [NUM_CONTROL_PORTS-1:0] key_current;
  logic [NUM_CONTROL_PORTS-1:0] held_live;
  logic [NUM_CONTROL_PORTS-1:0] effective_valid;
  logic [NUM_CONTROL_PORTS-1:0][KEY_SCOPE_W-1:0] effective_scope;
  logic pair_match;
  logic [SCOPE_W-1:0] pair_scope;
  logic scope_ready;
  logic keys_drop;
  logic nonce_enable;

  // Qualify keys against the nonce of this cycle
  for (genvar p = 0; p < NUM_CONTROL_PORTS; p++) begin : g_key
    assign key_current[p] = key_valid[p] && key_nonce[p] == nonce_q
        && key_scope[p] < KEY_SCOPE_W'(NUM_SCOPES);
    assign held_live[p] = held_valid_q[p] && held_age_q[p] < reset_window;
    assign effective_valid[p] = key_current[p] || held_live[p];
    assign effective_scope[p] = key_current[p] ? key_scope[p] : held_scope_q[p];
  end

  // Match a new key with the other port's key
  assign pair_match = (|key_current) && (&effective_valid)
      && effective_scope[CONTROL_DESK] == effective_scope[CONTROL_SAFETY];
  assign pair_scope = SCOPE_W'(effective_scope[CONTROL_DESK]);
  assign tripped_slots = SCOPE_SLOTS'(scope_tripped);
  assign clear_slots = SCOPE_SLOTS'(scope_cause_clear);
  assign walked_slots = SCOPE_SLOTS'(scope_walked);

  // Refuse a scope that a running walk still covers
  assign scope_ready = tripped_slots[pair_scope] && clear_slots[pair_scope] &&
      !walked_slots[pair_scope];

  // Refuse the reset when a trip arrives in the same cycle
  assign reset_valid = pair_match && scope_ready && !trip_any;
  assign reset_scope = pair_scope;

  // Drop every key when the nonce moves or a pair is used up
  assign keys_drop = trip_any || pair_match;

  for (genvar p = 0; p < NUM_CONTROL_PORTS; p++) begin : g_held
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_valid_q[p] <= 1'b0;
      end else begin
        held_valid_q[p] <= !keys_drop && effective_valid[p];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_scope_q[p] <= '0;
        held_age_q[p]   <= '0;
      end else if (key_current[p]) begin
        held_scope_q[p] <= key_scope[p];
        held_age_q[p]   <= '0;
      end else if (held_live[p]) begin
        held_age_q[p] <= held_age_q[p] + 1'b1;
      end
    end
  end

  // Move the nonce once per cycle with a trip or a reset
  assign nonce_enable = trip_any || reset_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonce_q <= '0;
    end else if (nonce_enable) begin
      nonce_q <= nonce_q + 1'b1;
    end
  end

  assign nonce = nonce_q;

endmodule
