// Two-key reset checker

module pl_kill_reset_checker
  import pl_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic [ TIMEOUT_W-1:0]              reset_window,
    input logic [           1:0]              key_valid,
    input logic [           1:0][        7:0] key_scope,
    input logic [           1:0][NONCE_W-1:0] key_nonce,
    input logic                               trip_any,
    input logic [NUM_SCOPES-1:0]              scope_tripped,
    input logic [NUM_SCOPES-1:0]              scope_cause_clear,
    input logic [NUM_SCOPES-1:0]              scope_walked,
    input logic [   NONCE_W-1:0]              nonce,
    input logic                               reset_valid,
    input logic [   SCOPE_W-1:0]              reset_scope
);

  localparam int unsigned NUM_KEYS = 2;

  // Last key from each port that carried the nonce of its cycle
  logic [NUM_KEYS-1:0] last_valid_q;
  logic [NUM_KEYS-1:0][7:0] last_scope_q;
  logic [NUM_KEYS-1:0][NONCE_W-1:0] last_nonce_q;
  logic [NUM_KEYS-1:0][TIMEOUT_W:0] last_age_q;
  logic [NUM_KEYS-1:0] key_now;
  logic [NUM_KEYS-1:0] key_ok;

  for (genvar p = 0; p < NUM_KEYS; p++) begin : g_key
    assign key_now[p] = key_valid[p] && key_nonce[p] == nonce && key_scope[p] < 8'(NUM_SCOPES);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_valid_q[p] <= 1'b0;
        last_scope_q[p] <= '0;
        last_nonce_q[p] <= '0;
        last_age_q[p]   <= '0;
      end else if (key_now[p]) begin
        last_valid_q[p] <= 1'b1;
        last_scope_q[p] <= key_scope[p];
        last_nonce_q[p] <= key_nonce[p];
        last_age_q[p]   <= 1;
      end else if (last_age_q[p] != '1) begin
        last_age_q[p] <= last_age_q[p] + 1'b1;
      end
    end

    // The port wrote a current key for this scope within the window
    assign key_ok[p] = key_now[p] ? key_scope[p] == 8'(reset_scope)
        : last_valid_q[p] && last_scope_q[p] == 8'(reset_scope) && last_nonce_q[p] == nonce
          && last_age_q[p] <= (TIMEOUT_W + 1)'(reset_window);
  end

  // No reset without two matching keys within the window
  assert property (@(posedge clk) disable iff (!rst_n) reset_valid |-> &key_ok)
  else $error("pl_kill_reset_checker: reset of scope %0d without two current keys", reset_scope);

  assert property (@(posedge clk) disable iff (!rst_n) reset_valid |-> |key_now)
  else $error("pl_kill_reset_checker: reset without a key in its cycle");

  // Only a tripped scope whose cause has cleared
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_valid |-> scope_tripped[reset_scope] && scope_cause_clear[reset_scope])
  else $error("pl_kill_reset_checker: reset of scope %0d not tripped or not cleared", reset_scope);

  // Never a scope that a running walk covers
  assert property (@(posedge clk) disable iff (!rst_n) reset_valid |-> !scope_walked[reset_scope])
  else $error("pl_kill_reset_checker: reset of scope %0d during its walk", reset_scope);

  // A trip in the same cycle wins
  assert property (@(posedge clk) disable iff (!rst_n) trip_any |-> !reset_valid)
  else $error("pl_kill_reset_checker: reset in a trip cycle");

  // Nonce moves on every trip and reset, and only then
  assert property (@(posedge clk) disable iff (!rst_n) trip_any || reset_valid |=> nonce != $past(
      nonce
  ))
  else $error("pl_kill_reset_checker: nonce kept across a trip or reset");

  assert property (@(posedge clk) disable iff (!rst_n) !trip_any && !reset_valid |=> nonce == $past(
      nonce
  ))
  else $error("pl_kill_reset_checker: nonce moved without a trip or reset");

  // Two keys that match give a reset unless a trip or the scope state refuses it
  assert property (@(posedge clk) disable iff (!rst_n)
      key_now[0] && key_now[1] && key_scope[0] == key_scope[1] && key_scope[0] < 8'(NUM_SCOPES)
      && !trip_any && scope_tripped[key_scope[0][SCOPE_W-1:0]]
      && scope_cause_clear[key_scope[0][SCOPE_W-1:0]]
      && !scope_walked[key_scope[0][SCOPE_W-1:0]] |-> reset_valid)
  else $error("pl_kill_reset_checker: same-cycle matching keys refused");

endmodule
