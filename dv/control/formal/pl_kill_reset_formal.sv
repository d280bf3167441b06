// Two-key reset proof harness

module pl_kill_reset_formal
  import pl_pkg::*;
#(
    localparam int unsigned NUM_KEYS = 2,
    localparam int unsigned KEY_SCOPE_W = 8
) (
    input logic                                   clk,
    input logic [ TIMEOUT_W-1:0]                  reset_window,
    input logic [  NUM_KEYS-1:0]                  key_valid,
    input logic [  NUM_KEYS-1:0][KEY_SCOPE_W-1:0] key_scope,
    input logic [  NUM_KEYS-1:0][    NONCE_W-1:0] key_nonce,
    input logic                                   trip_any,
    input logic [NUM_SCOPES-1:0]                  scope_tripped,
    input logic [NUM_SCOPES-1:0]                  scope_cause_clear,
    input logic [NUM_SCOPES-1:0]                  scope_walked
);

  localparam int unsigned AGE_W = TIMEOUT_W + 1;

  logic started_q = 1'b0;
  logic rst_n;
  logic [NONCE_W-1:0] nonce;
  logic reset_valid;
  logic [SCOPE_W-1:0] reset_scope;

  // Reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  pl_kill_reset u_reset (
      .clk              (clk),
      .rst_n            (rst_n),
      .reset_window     (reset_window),
      .key_valid        (key_valid),
      .key_scope        (key_scope),
      .key_nonce        (key_nonce),
      .trip_any         (trip_any),
      .scope_tripped    (scope_tripped),
      .scope_cause_clear(scope_cause_clear),
      .scope_walked     (scope_walked),
      .nonce            (nonce),
      .reset_valid      (reset_valid),
      .reset_scope      (reset_scope)
  );

  // Remember the last key from each port that carried the nonce of its cycle
  logic [NUM_KEYS-1:0] key_now;
  logic [NUM_KEYS-1:0] key_ok;
  logic [NUM_KEYS-1:0] last_valid_q;
  logic [NUM_KEYS-1:0][KEY_SCOPE_W-1:0] last_scope_q;
  logic [NUM_KEYS-1:0][NONCE_W-1:0] last_nonce_q;
  logic [NUM_KEYS-1:0][AGE_W-1:0] last_age_q;

  for (genvar p = 0; p < NUM_KEYS; p++) begin : g_key
    assign key_now[p] = key_valid[p] && key_nonce[p] == nonce
        && key_scope[p] < KEY_SCOPE_W'(NUM_SCOPES);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        last_valid_q[p] <= 1'b0;
        last_scope_q[p] <= '0;
        last_nonce_q[p] <= '0;
        last_age_q[p]   <= '0;
      end else if (key_now[p]) begin
        last_valid_q[p] <= 1'b1;
        last_scope_q[p] <= key_scope[p];
        last_nonce_q[p] <= key_nonce[p];
        last_age_q[p]   <= AGE_W'(1);
      end else if (last_age_q[p] != '1) begin
        last_age_q[p] <= last_age_q[p] + 1'b1;
      end
    end

    // This port wrote a current key for the reset scope within the window
    assign key_ok[p] = key_now[p] ? key_scope[p] == KEY_SCOPE_W'(reset_scope)
        : last_valid_q[p] && last_scope_q[p] == KEY_SCOPE_W'(reset_scope)
          && last_nonce_q[p] == nonce && last_age_q[p] <= AGE_W'(reset_window);

    // Tie the held keys to the remembered ones, so induction starts from real states
    always_comb begin
      if (rst_n && u_reset.held_valid_q[p]) begin
        assert (last_valid_q[p]);
        assert (last_scope_q[p] == u_reset.held_scope_q[p]);
        assert (last_nonce_q[p] == nonce);
        assert (last_age_q[p] == AGE_W'(u_reset.held_age_q[p]) + 1'b1);
        assert (u_reset.held_scope_q[p] < KEY_SCOPE_W'(NUM_SCOPES));
      end
    end
  end

  // No reset without two current keys for its scope within the window
  always_comb begin
    if (rst_n && reset_valid) begin
      assert (key_ok == '1);
      assert (key_now != '0);
      assert (scope_tripped[reset_scope] && scope_cause_clear[reset_scope]);
      assert (!scope_walked[reset_scope]);
      assert (!trip_any);
    end
  end

  // Two matching keys in one cycle reset a tripped, cleared, unwalked scope unless a trip wins
  always_comb begin
    if (rst_n && key_now == '1 && key_scope[0] == key_scope[1] && !trip_any
        && scope_tripped[key_scope[0][SCOPE_W-1:0]] && scope_cause_clear[key_scope[0][SCOPE_W-1:0]]
        && !scope_walked[key_scope[0][SCOPE_W-1:0]])
    begin
      assert (reset_valid);
    end
  end

  // Nonce moves on every trip and reset, and only then
  logic [NONCE_W-1:0] nonce_last_q;
  logic nonce_change_q;
  logic checked_q = 1'b0;

  always_ff @(posedge clk) begin
    nonce_last_q <= nonce;
    nonce_change_q <= trip_any || reset_valid;
    checked_q <= rst_n;
  end

  always_comb begin
    if (rst_n && checked_q) begin
      assert ((nonce != nonce_last_q) == nonce_change_q);
    end
  end

endmodule
