// Egress scope check

module pl_egress_scope
  import pl_pkg::*;
(
    input  pl_kill_state_t                 kill_state,
    input  pl_msg_type_e                   mtype,
    input  logic           [   PORT_W-1:0] port,
    input  logic           [ACCOUNT_W-1:0] account,
    input  logic           [SESSION_W-1:0] session,
    input  logic                           gate,
    output logic                           closed
);

  logic tripped;
  logic cancel_only;
  logic order_type;

  // Look up the four scopes of the message
  assign tripped = kill_state.port_tripped[port]
      || kill_state.account_tripped[account]
      || kill_state.session_tripped[session]
      || kill_state.global_tripped;

  assign cancel_only = kill_state.port_cancel_only[port]
      || kill_state.account_cancel_only[account]
      || kill_state.session_cancel_only[session]
      || kill_state.global_cancel_only;

  // Close new orders and replaces on cancel-only, everything on tripped
  assign order_type = (mtype == MSG_NEW) || (mtype == MSG_REPLACE);
  assign closed = !gate && (tripped || (order_type && cancel_only));

endmodule
