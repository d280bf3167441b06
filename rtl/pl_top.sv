// Puelo-PTR top level

module pl_top
  import pl_pkg::*;
#(
    parameter int unsigned SLOT_DEPTH   = NUM_SLOTS,
    parameter int unsigned SYMBOL_DEPTH = NUM_SYMBOLS,
    parameter int unsigned HANDLE_DEPTH = NUM_HANDLES,
    parameter int unsigned SMP_LEVELS   = NUM_SMP_LEVELS
) (
    input logic clk,
    input logic rst_n,

    // time of day
    input logic [TOD_W-1:0] tod,

    // strategy ingress, one stream per port
    input  logic [NUM_PORTS-1:0]       ingress_tvalid,
    output logic [NUM_PORTS-1:0]       ingress_tready,
    input  logic [NUM_PORTS-1:0][63:0] ingress_tdata,
    input  logic [NUM_PORTS-1:0]       ingress_tlast,

    // strategy responses, one stream per port
    output logic [NUM_PORTS-1:0]       response_tvalid,
    input  logic [NUM_PORTS-1:0]       response_tready,
    output logic [NUM_PORTS-1:0][63:0] response_tdata,
    output logic [NUM_PORTS-1:0]       response_tlast,

    // session egress
    output logic [NUM_SESSIONS-1:0]       egress_tvalid,
    input  logic [NUM_SESSIONS-1:0]       egress_tready,
    output logic [NUM_SESSIONS-1:0][63:0] egress_tdata,
    output logic [NUM_SESSIONS-1:0]       egress_tlast,

    // session echo
    input  logic [NUM_SESSIONS-1:0]       echo_tvalid,
    output logic [NUM_SESSIONS-1:0]       echo_tready,
    input  logic [NUM_SESSIONS-1:0][63:0] echo_tdata,
    input  logic [NUM_SESSIONS-1:0]       echo_tlast,

    // drop copy
    input  logic        dropcopy_tvalid,
    output logic        dropcopy_tready,
    input  logic [63:0] dropcopy_tdata,
    input  logic        dropcopy_tlast,

    // reference prices
    input  logic        refprice_tvalid,
    output logic        refprice_tready,
    input  logic [63:0] refprice_tdata,
    input  logic        refprice_tlast,

    // risk desk control port
    input  logic                     desk_awvalid,
    output logic                     desk_awready,
    input  logic [  AXIL_ADDR_W-1:0] desk_awaddr,
    input  logic [              2:0] desk_awprot,
    input  logic                     desk_wvalid,
    output logic                     desk_wready,
    input  logic [  AXIL_DATA_W-1:0] desk_wdata,
    input  logic [AXIL_DATA_W/8-1:0] desk_wstrb,
    output logic                     desk_bvalid,
    input  logic                     desk_bready,
    output logic [              1:0] desk_bresp,
    input  logic                     desk_arvalid,
    output logic                     desk_arready,
    input  logic [  AXIL_ADDR_W-1:0] desk_araddr,
    input  logic [              2:0] desk_arprot,
    output logic                     desk_rvalid,
    input  logic                     desk_rready,
    output logic [  AXIL_DATA_W-1:0] desk_rdata,
    output logic [              1:0] desk_rresp,

    // safety controller control port
    input  logic                     safety_awvalid,
    output logic                     safety_awready,
    input  logic [  AXIL_ADDR_W-1:0] safety_awaddr,
    input  logic [              2:0] safety_awprot,
    input  logic                     safety_wvalid,
    output logic                     safety_wready,
    input  logic [  AXIL_DATA_W-1:0] safety_wdata,
    input  logic [AXIL_DATA_W/8-1:0] safety_wstrb,
    output logic                     safety_bvalid,
    input  logic                     safety_bready,
    output logic [              1:0] safety_bresp,
    input  logic                     safety_arvalid,
    output logic                     safety_arready,
    input  logic [  AXIL_ADDR_W-1:0] safety_araddr,
    input  logic [              2:0] safety_arprot,
    output logic                     safety_rvalid,
    input  logic                     safety_rready,
    output logic [  AXIL_DATA_W-1:0] safety_rdata,
    output logic [              1:0] safety_rresp,

    // hardware inhibit per session
    output logic [NUM_SESSIONS-1:0] session_inhibit
);

  // Reset and initialization
  logic rst_n_sync;
  logic init_done;

  pl_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync)
  );

  // Shared state
  pl_cfg_t                                              cfg;
  pl_kill_state_t                                       kill_state;

  // Framer to arbiter
  logic             [    NUM_PORTS-1:0]                 frm_arb_order_valid;
  pl_msg_t          [    NUM_PORTS-1:0]                 frm_arb_order_msg;
  logic             [    NUM_PORTS-1:0]                 frm_arb_order_next_valid;
  logic             [    NUM_PORTS-1:0][ SESSION_W-1:0] frm_arb_order_next_session;
  logic             [    NUM_PORTS-1:0]                 frm_arb_cancel_valid;
  pl_msg_t          [    NUM_PORTS-1:0]                 frm_arb_cancel_msg;
  logic             [    NUM_PORTS-1:0]                 frm_arb_cancel_next_valid;
  logic             [    NUM_PORTS-1:0][ SESSION_W-1:0] frm_arb_cancel_next_session;
  logic             [    NUM_PORTS-1:0]                 arb_frm_order_pop;
  logic             [    NUM_PORTS-1:0]                 arb_frm_cancel_pop;

  // Framer to response mux and watchdog
  logic             [    NUM_PORTS-1:0]                 frm_rsp_valid;
  logic             [    NUM_PORTS-1:0]                 frm_rsp_ready;
  pl_rsp_t          [    NUM_PORTS-1:0]                 frm_rsp;
  logic             [    NUM_PORTS-1:0]                 rsp_frm_credit;
  logic             [    NUM_PORTS-1:0]                 frm_wdog_heartbeat;
  logic             [    NUM_PORTS-1:0]                 frm_stats_accepted;

  // Arbiter and lane
  logic             [ NUM_SESSIONS-1:0]                 arb_lane_valid;
  pl_msg_t          [ NUM_SESSIONS-1:0]                 arb_lane_msg;
  logic             [ NUM_SESSIONS-1:0]                 lane_arb_pop;
  logic             [    NUM_LANES-1:0]                 lane_arb_credit_valid;
  logic             [    NUM_LANES-1:0][ SESSION_W-1:0] lane_arb_credit_session;
  logic             [ NUM_SESSIONS-1:0]                 lane_arb_gate_request;
  logic             [ NUM_SESSIONS-1:0]                 arb_lane_gate_grant;

  // Lane and egress
  logic             [    NUM_LANES-1:0]                 lane_egr_valid;
  pl_egress_entry_t [    NUM_LANES-1:0]                 lane_egr_entry;
  logic                                                 egr_lane_unwind_valid;
  pl_unwind_t                                           egr_lane_unwind;
  logic                                                 lane_egr_unwind_ready;
  logic             [ NUM_SESSIONS-1:0][           1:0] egr_arb_credit_count;

  // Responses
  logic             [    NUM_LANES-1:0]                 lane_rsp_valid;
  pl_rsp_req_t      [    NUM_LANES-1:0]                 lane_rsp;
  logic             [ NUM_SESSIONS-1:0]                 egr_rsp_valid;
  logic             [ NUM_SESSIONS-1:0]                 egr_rsp_ready;
  pl_rsp_req_t      [ NUM_SESSIONS-1:0]                 egr_rsp;
  logic             [ NUM_SESSIONS-1:0]                 egr_stats_gate_cancel;

  // Echo
  logic             [ NUM_SESSIONS-1:0]                 echo_egr_hold;
  logic             [ NUM_SESSIONS-1:0]                 egr_wheel_start_valid;
  logic             [ NUM_SESSIONS-1:0][  HANDLE_W-1:0] egr_wheel_start_handle;
  logic             [ NUM_SESSIONS-1:0]                 egr_wheel_start_cancel;
  logic             [ NUM_SESSIONS-1:0]                 wheel_egr_hold;
  logic             [    NUM_LANES-1:0]                 wheel_lane_init_done;
  logic             [    NUM_LANES-1:0]                 wheel_lane_report_valid;
  logic             [    NUM_LANES-1:0][  HANDLE_W-1:0] wheel_lane_report_handle;
  logic             [    NUM_LANES-1:0]                 wheel_lane_report_cancel;
  logic             [    NUM_LANES-1:0]                 lane_wheel_report_take;
  logic             [    NUM_LANES-1:0]                 lane_wheel_unlink_valid;
  logic             [    NUM_LANES-1:0][  HANDLE_W-1:0] lane_wheel_unlink_handle;
  logic             [    NUM_LANES-1:0]                 lane_wheel_unlink_cancel;
  logic             [ NUM_SESSIONS-1:0]                 echo_kill_trip_valid;
  pl_trip_t         [ NUM_SESSIONS-1:0]                 echo_kill_trip;
  logic             [ NUM_SESSIONS-1:0]                 echo_kill_clear;
  logic             [ NUM_SESSIONS-1:0]                 echo_wdog_message;
  logic             [ NUM_SESSIONS-1:0]                 echo_wdog_inflight;
  logic             [ NUM_SESSIONS-1:0]                 echo_stats_match;
  logic             [ NUM_SESSIONS-1:0]                 echo_stats_fault;

  // Kill controller
  logic             [    NUM_LANES-1:0]                 lane_kill_trip_valid;
  pl_trip_t         [    NUM_LANES-1:0]                 lane_kill_trip;
  logic             [              1:0]                 reg_kill_trip_valid;
  logic             [              1:0][   SCOPE_W-1:0] reg_kill_trip_scope;
  logic             [              1:0]                 reg_kill_key_valid;
  logic             [              1:0][          31:0] reg_kill_key;
  logic                                                 reg_kill_arm_valid;
  logic             [      SCOPE_W-1:0]                 reg_kill_arm_scope;
  logic             [NUM_WATCHDOGS-1:0]                 wdog_kill_expire;
  logic             [NUM_WATCHDOGS-1:0]                 wdog_kill_clear;
  logic             [   NUM_SCOPES-1:0][           1:0] kill_reg_scope_state;
  logic             [      NONCE_W-1:0]                 kill_reg_nonce;
  logic                                                 reg_kill_ring_read;
  logic             [              7:0]                 reg_kill_ring_select;
  pl_event_t                                            kill_reg_ring_record;
  logic             [             31:0]                 kill_reg_ring_count;
  logic             [             31:0]                 kill_reg_ring_lost;
  logic                                                 kill_reg_ring_overflow;
  logic                                                 kill_reg_walk_active;
  logic                                                 mem_kill_trip_valid;
  pl_trip_t                                             mem_kill_trip;
  logic                                                 mem_kill_held;

  // Mass-cancel walk
  logic                                                 kill_lane_walk_valid;
  logic             [     HANDLE_W-1:0]                 kill_lane_walk_handle;
  logic                                                 lane_kill_walk_ready;
  logic             [   NUM_SCOPES-1:0]                 kill_lane_walked;
  logic                                                 lane_kill_walk_done;
  logic                                                 lane_kill_walk_left;
  logic                                                 lane_kill_walk_sent;
  logic             [    SESSION_W-1:0]                 lane_kill_walk_session;
  logic             [       HANDLE_W:0]                 lane_kill_handle_count;
  logic             [ NUM_SESSIONS-1:0]                 egr_kill_gate_done;
  logic                                                 egr_kill_unwind_idle;

  // Register tables
  logic                                                 reg_lane_req_valid;
  pl_table_req_t                                        reg_lane_req;
  logic                                                 lane_reg_req_ready;
  logic                                                 lane_reg_rsp_valid;
  pl_table_rsp_t                                        lane_reg_rsp;
  logic             [ NUM_ACCOUNTS-1:0][NOTIONAL_W-1:0] lane_reg_open_buy;
  logic             [ NUM_ACCOUNTS-1:0][NOTIONAL_W-1:0] lane_reg_open_sell;

  // Memory protection
  pl_inject_t                                           reg_lane_inject;
  logic             [    NUM_LANES-1:0]                 lane_reg_inject_done;
  logic             [    NUM_LANES-1:0]                 lane_mem_event_valid;
  pl_mem_event_t    [    NUM_LANES-1:0]                 lane_mem_event;
  logic             [    NUM_LANES-1:0]                 lane_mem_scrub_pass;

  // Watchdogs and statistics
  logic             [              1:0]                 reg_wdog_heartbeat;
  logic             [NUM_WATCHDOGS-1:0]                 reg_wdog_timeout_write;
  logic                                                 lane_wdog_dropcopy;
  logic                                                 lane_wdog_refprice;
  logic             [NUM_WATCHDOGS-1:0]                 wdog_heartbeat;
  logic             [NUM_WATCHDOGS-1:0]                 wdog_qualify;
  logic             [             15:0]                 reg_stats_addr;
  logic             [             31:0]                 stats_reg_rdata;
  logic                                                 lane_stats_dropcopy_applied;
  logic                                                 lane_stats_dropcopy_discarded;
  logic                                                 lane_stats_refprice_applied;
  logic                                                 lane_stats_refprice_gap;
  logic             [    NUM_LANES-1:0]                 lane_stats_operation;
  logic                                                 lane_stats_paired;

  // Ingress framers
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_framer
    pl_framer #(
        .PORT_ID     (port),
        .SLOT_DEPTH  (SLOT_DEPTH),
        .SYMBOL_DEPTH(SYMBOL_DEPTH)
    ) u_framer (
        .clk                        (clk),
        .rst_n                      (rst_n_sync),
        .init_done                  (init_done),
        .tod                        (tod),
        .ingress_tvalid             (ingress_tvalid[port]),
        .ingress_tready             (ingress_tready[port]),
        .ingress_tdata              (ingress_tdata[port]),
        .ingress_tlast              (ingress_tlast[port]),
        .frm_rsp_valid              (frm_rsp_valid[port]),
        .frm_rsp_ready              (frm_rsp_ready[port]),
        .frm_rsp                    (frm_rsp[port]),
        .rsp_frm_credit             (rsp_frm_credit[port]),
        .frm_wdog_heartbeat         (frm_wdog_heartbeat[port]),
        .frm_stats_accepted         (frm_stats_accepted[port]),
        .frm_arb_order_valid        (frm_arb_order_valid[port]),
        .frm_arb_order_msg          (frm_arb_order_msg[port]),
        .frm_arb_order_next_valid   (frm_arb_order_next_valid[port]),
        .frm_arb_order_next_session (frm_arb_order_next_session[port]),
        .frm_arb_cancel_valid       (frm_arb_cancel_valid[port]),
        .frm_arb_cancel_msg         (frm_arb_cancel_msg[port]),
        .frm_arb_cancel_next_valid  (frm_arb_cancel_next_valid[port]),
        .frm_arb_cancel_next_session(frm_arb_cancel_next_session[port]),
        .arb_frm_order_pop          (arb_frm_order_pop[port]),
        .arb_frm_cancel_pop         (arb_frm_cancel_pop[port])
    );
  end

  // Admission arbiter
  pl_arbiter u_arbiter (
      .clk                        (clk),
      .rst_n                      (rst_n_sync),
      .cfg                        (cfg),
      .frm_arb_order_valid        (frm_arb_order_valid),
      .frm_arb_order_msg          (frm_arb_order_msg),
      .frm_arb_order_next_valid   (frm_arb_order_next_valid),
      .frm_arb_order_next_session (frm_arb_order_next_session),
      .frm_arb_cancel_valid       (frm_arb_cancel_valid),
      .frm_arb_cancel_msg         (frm_arb_cancel_msg),
      .frm_arb_cancel_next_valid  (frm_arb_cancel_next_valid),
      .frm_arb_cancel_next_session(frm_arb_cancel_next_session),
      .arb_frm_order_pop          (arb_frm_order_pop),
      .arb_frm_cancel_pop         (arb_frm_cancel_pop),
      .arb_lane_valid             (arb_lane_valid),
      .arb_lane_msg               (arb_lane_msg),
      .lane_arb_pop               (lane_arb_pop),
      .lane_arb_credit_valid      (lane_arb_credit_valid),
      .lane_arb_credit_session    (lane_arb_credit_session),
      .egr_arb_credit_count       (egr_arb_credit_count),
      .lane_arb_gate_request      (lane_arb_gate_request),
      .arb_lane_gate_grant        (arb_lane_gate_grant)
  );

  // Check lanes
  pl_lane #(
      .SLOT_DEPTH  (SLOT_DEPTH),
      .SYMBOL_DEPTH(SYMBOL_DEPTH),
      .HANDLE_DEPTH(HANDLE_DEPTH),
      .SMP_LEVELS  (SMP_LEVELS)
  ) u_lane (
      .clk                          (clk),
      .rst_n                        (rst_n_sync),
      .tod                          (tod),
      .cfg                          (cfg),
      .kill_state                   (kill_state),
      .init_done                    (init_done),
      .wheel_lane_init_done         (wheel_lane_init_done),
      .arb_lane_valid               (arb_lane_valid),
      .arb_lane_msg                 (arb_lane_msg),
      .lane_arb_pop                 (lane_arb_pop),
      .lane_arb_credit_valid        (lane_arb_credit_valid),
      .lane_arb_credit_session      (lane_arb_credit_session),
      .lane_arb_gate_request        (lane_arb_gate_request),
      .arb_lane_gate_grant          (arb_lane_gate_grant),
      .kill_lane_walk_valid         (kill_lane_walk_valid),
      .kill_lane_walk_handle        (kill_lane_walk_handle),
      .lane_kill_walk_ready         (lane_kill_walk_ready),
      .kill_lane_walked             (kill_lane_walked),
      .lane_kill_walk_done          (lane_kill_walk_done),
      .lane_kill_walk_left          (lane_kill_walk_left),
      .lane_kill_walk_sent          (lane_kill_walk_sent),
      .lane_kill_walk_session       (lane_kill_walk_session),
      .lane_kill_handle_count       (lane_kill_handle_count),
      .dropcopy_tvalid              (dropcopy_tvalid),
      .dropcopy_tready              (dropcopy_tready),
      .dropcopy_tdata               (dropcopy_tdata),
      .dropcopy_tlast               (dropcopy_tlast),
      .refprice_tvalid              (refprice_tvalid),
      .refprice_tready              (refprice_tready),
      .refprice_tdata               (refprice_tdata),
      .refprice_tlast               (refprice_tlast),
      .lane_egr_valid               (lane_egr_valid),
      .lane_egr_entry               (lane_egr_entry),
      .egr_lane_unwind_valid        (egr_lane_unwind_valid),
      .egr_lane_unwind              (egr_lane_unwind),
      .lane_egr_unwind_ready        (lane_egr_unwind_ready),
      .lane_rsp_valid               (lane_rsp_valid),
      .lane_rsp                     (lane_rsp),
      .lane_kill_trip_valid         (lane_kill_trip_valid),
      .lane_kill_trip               (lane_kill_trip),
      .reg_lane_req_valid           (reg_lane_req_valid),
      .reg_lane_req                 (reg_lane_req),
      .lane_reg_req_ready           (lane_reg_req_ready),
      .lane_reg_rsp_valid           (lane_reg_rsp_valid),
      .lane_reg_rsp                 (lane_reg_rsp),
      .lane_reg_open_buy            (lane_reg_open_buy),
      .lane_reg_open_sell           (lane_reg_open_sell),
      .reg_lane_inject              (reg_lane_inject),
      .lane_reg_inject_done         (lane_reg_inject_done),
      .lane_mem_event_valid         (lane_mem_event_valid),
      .lane_mem_event               (lane_mem_event),
      .lane_mem_scrub_pass          (lane_mem_scrub_pass),
      .lane_wdog_dropcopy           (lane_wdog_dropcopy),
      .lane_wdog_refprice           (lane_wdog_refprice),
      .lane_stats_dropcopy_applied  (lane_stats_dropcopy_applied),
      .lane_stats_dropcopy_discarded(lane_stats_dropcopy_discarded),
      .lane_stats_refprice_applied  (lane_stats_refprice_applied),
      .lane_stats_refprice_gap      (lane_stats_refprice_gap),
      .wheel_lane_report_valid      (wheel_lane_report_valid),
      .wheel_lane_report_handle     (wheel_lane_report_handle),
      .wheel_lane_report_cancel     (wheel_lane_report_cancel),
      .lane_wheel_report_take       (lane_wheel_report_take),
      .lane_wheel_unlink_valid      (lane_wheel_unlink_valid),
      .lane_wheel_unlink_handle     (lane_wheel_unlink_handle),
      .lane_wheel_unlink_cancel     (lane_wheel_unlink_cancel),
      .lane_stats_operation         (lane_stats_operation),
      .lane_stats_paired            (lane_stats_paired)
  );

  // Ack-deadline timer wheels, one per lane
  pl_ack_wheel_pair #(
      .HANDLE_DEPTH(HANDLE_DEPTH)
  ) u_ack_wheel (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .cfg_ack_timeout         (cfg.ack_timeout),
      .wheel_lane_init_done    (wheel_lane_init_done),
      .egr_wheel_start_valid   (egr_wheel_start_valid),
      .egr_wheel_start_handle  (egr_wheel_start_handle),
      .egr_wheel_start_cancel  (egr_wheel_start_cancel),
      .wheel_egr_hold          (wheel_egr_hold),
      .lane_wheel_unlink_valid (lane_wheel_unlink_valid),
      .lane_wheel_unlink_handle(lane_wheel_unlink_handle),
      .lane_wheel_unlink_cancel(lane_wheel_unlink_cancel),
      .wheel_lane_report_valid (wheel_lane_report_valid),
      .wheel_lane_report_handle(wheel_lane_report_handle),
      .wheel_lane_report_cancel(wheel_lane_report_cancel),
      .lane_wheel_report_take  (lane_wheel_report_take)
  );

  // Egress mux
  pl_egress u_egress (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .tod                  (tod),
      .kill_state           (kill_state),
      .lane_egr_valid       (lane_egr_valid),
      .lane_egr_entry       (lane_egr_entry),
      .egress_tvalid        (egress_tvalid),
      .egress_tready        (egress_tready),
      .egress_tdata         (egress_tdata),
      .egress_tlast         (egress_tlast),
      .echo_egr_hold        (echo_egr_hold),
      .egr_arb_credit_count (egr_arb_credit_count),
      .egr_lane_unwind_valid(egr_lane_unwind_valid),
      .egr_lane_unwind      (egr_lane_unwind),
      .lane_egr_unwind_ready(lane_egr_unwind_ready),
      .egr_rsp_valid        (egr_rsp_valid),
      .egr_rsp_ready        (egr_rsp_ready),
      .egr_rsp              (egr_rsp),
      .egr_stats_gate_cancel(egr_stats_gate_cancel),
      .egr_kill_gate_done   (egr_kill_gate_done),
      .egr_kill_unwind_idle (egr_kill_unwind_idle),
      .egr_wheel_start_valid (egr_wheel_start_valid),
      .egr_wheel_start_handle(egr_wheel_start_handle),
      .egr_wheel_start_cancel(egr_wheel_start_cancel),
      .wheel_egr_hold        (wheel_egr_hold)
  );

  // Response mux
  pl_response u_response (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .frm_rsp_valid  (frm_rsp_valid),
      .frm_rsp_ready  (frm_rsp_ready),
      .frm_rsp        (frm_rsp),
      .lane_rsp_valid (lane_rsp_valid),
      .lane_rsp       (lane_rsp),
      .egr_rsp_valid  (egr_rsp_valid),
      .egr_rsp_ready  (egr_rsp_ready),
      .egr_rsp        (egr_rsp),
      .rsp_frm_credit (rsp_frm_credit),
      .response_tvalid(response_tvalid),
      .response_tready(response_tready),
      .response_tdata (response_tdata),
      .response_tlast (response_tlast)
  );

  // Echo comparator
  pl_echo u_echo (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .init_done           (init_done),
      .cfg                 (cfg),
      .egress_tvalid       (egress_tvalid),
      .egress_tready       (egress_tready),
      .egress_tdata        (egress_tdata),
      .egress_tlast        (egress_tlast),
      .echo_tvalid         (echo_tvalid),
      .echo_tready         (echo_tready),
      .echo_tdata          (echo_tdata),
      .echo_tlast          (echo_tlast),
      .echo_egr_hold       (echo_egr_hold),
      .echo_kill_trip_valid(echo_kill_trip_valid),
      .echo_kill_trip      (echo_kill_trip),
      .echo_kill_clear     (echo_kill_clear),
      .echo_wdog_message   (echo_wdog_message),
      .echo_wdog_inflight  (echo_wdog_inflight),
      .echo_stats_match    (echo_stats_match),
      .echo_stats_fault    (echo_stats_fault)
  );

  // Kill controller
  pl_kill u_kill (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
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
      .kill_reg_scope_state(kill_reg_scope_state),
      .kill_reg_nonce      (kill_reg_nonce),
      .reg_kill_ring_read  (reg_kill_ring_read),
      .reg_kill_ring_select(reg_kill_ring_select),
      .kill_reg_ring_record(kill_reg_ring_record),
      .kill_reg_ring_count (kill_reg_ring_count),
      .kill_reg_ring_lost  (kill_reg_ring_lost),
      .kill_reg_ring_overflow(kill_reg_ring_overflow),
      .lane_kill_handle_count(lane_kill_handle_count),
      .egr_kill_unwind_idle(egr_kill_unwind_idle),
      .kill_lane_walk_valid(kill_lane_walk_valid),
      .kill_lane_walk_handle(kill_lane_walk_handle),
      .lane_kill_walk_ready(lane_kill_walk_ready),
      .kill_lane_walked    (kill_lane_walked),
      .lane_kill_walk_done (lane_kill_walk_done),
      .lane_kill_walk_left (lane_kill_walk_left),
      .lane_kill_walk_sent (lane_kill_walk_sent),
      .lane_kill_walk_session(lane_kill_walk_session),
      .egr_kill_gate_done  (egr_kill_gate_done),
      .kill_reg_walk_active(kill_reg_walk_active),
      .session_inhibit     (session_inhibit)
  );

  // Register file
  pl_regfile u_regfile (
      .clk                   (clk),
      .rst_n                 (rst_n_sync),
      .init_done             (init_done),
      .desk_awvalid          (desk_awvalid),
      .desk_awready          (desk_awready),
      .desk_awaddr           (desk_awaddr),
      .desk_awprot           (desk_awprot),
      .desk_wvalid           (desk_wvalid),
      .desk_wready           (desk_wready),
      .desk_wdata            (desk_wdata),
      .desk_wstrb            (desk_wstrb),
      .desk_bvalid           (desk_bvalid),
      .desk_bready           (desk_bready),
      .desk_bresp            (desk_bresp),
      .desk_arvalid          (desk_arvalid),
      .desk_arready          (desk_arready),
      .desk_araddr           (desk_araddr),
      .desk_arprot           (desk_arprot),
      .desk_rvalid           (desk_rvalid),
      .desk_rready           (desk_rready),
      .desk_rdata            (desk_rdata),
      .desk_rresp            (desk_rresp),
      .safety_awvalid        (safety_awvalid),
      .safety_awready        (safety_awready),
      .safety_awaddr         (safety_awaddr),
      .safety_awprot         (safety_awprot),
      .safety_wvalid         (safety_wvalid),
      .safety_wready         (safety_wready),
      .safety_wdata          (safety_wdata),
      .safety_wstrb          (safety_wstrb),
      .safety_bvalid         (safety_bvalid),
      .safety_bready         (safety_bready),
      .safety_bresp          (safety_bresp),
      .safety_arvalid        (safety_arvalid),
      .safety_arready        (safety_arready),
      .safety_araddr         (safety_araddr),
      .safety_arprot         (safety_arprot),
      .safety_rvalid         (safety_rvalid),
      .safety_rready         (safety_rready),
      .safety_rdata          (safety_rdata),
      .safety_rresp          (safety_rresp),
      .cfg                   (cfg),
      .reg_kill_trip_valid   (reg_kill_trip_valid),
      .reg_kill_trip_scope   (reg_kill_trip_scope),
      .reg_kill_key_valid    (reg_kill_key_valid),
      .reg_kill_key          (reg_kill_key),
      .reg_kill_arm_valid    (reg_kill_arm_valid),
      .reg_kill_arm_scope    (reg_kill_arm_scope),
      .kill_reg_scope_state  (kill_reg_scope_state),
      .kill_reg_nonce        (kill_reg_nonce),
      .reg_kill_ring_read    (reg_kill_ring_read),
      .reg_kill_ring_select  (reg_kill_ring_select),
      .kill_reg_ring_record  (kill_reg_ring_record),
      .kill_reg_ring_count   (kill_reg_ring_count),
      .kill_reg_ring_lost    (kill_reg_ring_lost),
      .kill_reg_ring_overflow(kill_reg_ring_overflow),
      .kill_reg_walk_active  (kill_reg_walk_active),
      .reg_lane_req_valid    (reg_lane_req_valid),
      .reg_lane_req          (reg_lane_req),
      .lane_reg_req_ready    (lane_reg_req_ready),
      .lane_reg_rsp_valid    (lane_reg_rsp_valid),
      .lane_reg_rsp          (lane_reg_rsp),
      .lane_reg_open_buy     (lane_reg_open_buy),
      .lane_reg_open_sell    (lane_reg_open_sell),
      .reg_lane_inject       (reg_lane_inject),
      .lane_reg_inject_done  (lane_reg_inject_done),
      .lane_mem_event_valid  (lane_mem_event_valid),
      .lane_mem_event        (lane_mem_event),
      .lane_mem_scrub_pass   (lane_mem_scrub_pass),
      .mem_kill_trip_valid   (mem_kill_trip_valid),
      .mem_kill_trip         (mem_kill_trip),
      .mem_kill_held         (mem_kill_held),
      .reg_stats_addr        (reg_stats_addr),
      .stats_reg_rdata       (stats_reg_rdata),
      .reg_wdog_heartbeat    (reg_wdog_heartbeat),
      .reg_wdog_timeout_write(reg_wdog_timeout_write)
  );

  // Watchdog heartbeat sources
  always_comb begin
    wdog_heartbeat = '0;
    wdog_qualify = '1;
    wdog_heartbeat[WDOG_PORT_BASE+:NUM_PORTS] = frm_wdog_heartbeat;
    wdog_heartbeat[WDOG_DESK] = reg_wdog_heartbeat[0];
    wdog_heartbeat[WDOG_SAFETY] = reg_wdog_heartbeat[1];
    wdog_heartbeat[WDOG_DROPCOPY] = lane_wdog_dropcopy;
    wdog_heartbeat[WDOG_ECHO_BASE+:NUM_SESSIONS] = echo_wdog_message;
    wdog_qualify[WDOG_ECHO_BASE+:NUM_SESSIONS] = echo_wdog_inflight;
    wdog_heartbeat[WDOG_REFPRICE] = lane_wdog_refprice;
  end

  // Heartbeat watchdogs
  pl_watchdog u_watchdog (
      .clk                   (clk),
      .rst_n                 (rst_n_sync),
      .cfg                   (cfg),
      .wdog_heartbeat        (wdog_heartbeat),
      .wdog_qualify          (wdog_qualify),
      .reg_wdog_timeout_write(reg_wdog_timeout_write),
      .wdog_kill_expire      (wdog_kill_expire),
      .wdog_kill_clear       (wdog_kill_clear)
  );

  // Statistics
  pl_stats u_stats (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .frm_stats_accepted     (frm_stats_accepted),
      .response_tvalid        (response_tvalid),
      .response_tready        (response_tready),
      .response_tdata         (response_tdata),
      .response_tlast         (response_tlast),
      .egress_tvalid          (egress_tvalid),
      .egress_tready          (egress_tready),
      .egress_tlast           (egress_tlast),
      .egr_stats_gate_cancel  (egr_stats_gate_cancel),
      .echo_stats_match       (echo_stats_match),
      .echo_stats_fault       (echo_stats_fault),
      .lane_stats_dc_applied  (lane_stats_dropcopy_applied),
      .lane_stats_dc_discarded(lane_stats_dropcopy_discarded),
      .lane_stats_px_applied  (lane_stats_refprice_applied),
      .lane_stats_px_gap      (lane_stats_refprice_gap),
      .lane_stats_operation   (lane_stats_operation),
      .lane_stats_paired      (lane_stats_paired),
      .reg_stats_addr         (reg_stats_addr),
      .stats_reg_rdata        (stats_reg_rdata)
  );

endmodule
