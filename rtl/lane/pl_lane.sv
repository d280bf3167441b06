// Two-lane check unit

module pl_lane
  import pl_pkg::*;
  import pl_lane_pkg::*;
#(
    parameter  int unsigned SLOT_DEPTH    = NUM_SLOTS,
    parameter  int unsigned SYMBOL_DEPTH  = NUM_SYMBOLS,
    parameter  int unsigned HANDLE_DEPTH  = NUM_HANDLES,
    parameter  int unsigned SMP_LEVELS    = NUM_SMP_LEVELS,
    localparam int unsigned SYMBOL_ADDR_W = (SYMBOL_DEPTH > 1) ? $clog2(SYMBOL_DEPTH) : 1
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic             [       TOD_W-1:0]                 tod,
    input  pl_cfg_t                                             cfg,
    input  pl_kill_state_t                                      kill_state,
    output logic                                                init_done,
    input  logic             [   NUM_LANES-1:0]                 wheel_lane_init_done,
    input  logic             [NUM_SESSIONS-1:0]                 arb_lane_valid,
    input  pl_msg_t          [NUM_SESSIONS-1:0]                 arb_lane_msg,
    output logic             [NUM_SESSIONS-1:0]                 lane_arb_pop,
    output logic             [   NUM_LANES-1:0]                 lane_arb_credit_valid,
    output logic             [   NUM_LANES-1:0][ SESSION_W-1:0] lane_arb_credit_session,
    output logic             [NUM_SESSIONS-1:0]                 lane_arb_gate_request,
    input  logic             [NUM_SESSIONS-1:0]                 arb_lane_gate_grant,
    input  logic                                                kill_lane_walk_valid,
    input  logic             [    HANDLE_W-1:0]                 kill_lane_walk_handle,
    output logic                                                lane_kill_walk_ready,
    input  logic             [  NUM_SCOPES-1:0]                 kill_lane_walked,
    output logic                                                lane_kill_walk_done,
    output logic                                                lane_kill_walk_left,
    output logic                                                lane_kill_walk_sent,
    output logic             [   SESSION_W-1:0]                 lane_kill_walk_session,
    output logic             [      HANDLE_W:0]                 lane_kill_handle_count,
    input  logic                                                dropcopy_tvalid,
    output logic                                                dropcopy_tready,
    input  logic             [      BEAT_W-1:0]                 dropcopy_tdata,
    input  logic                                                dropcopy_tlast,
    input  logic                                                refprice_tvalid,
    output logic                                                refprice_tready,
    input  logic             [      BEAT_W-1:0]                 refprice_tdata,
    input  logic                                                refprice_tlast,
    output logic             [   NUM_LANES-1:0]                 lane_egr_valid,
    output pl_egress_entry_t [   NUM_LANES-1:0]                 lane_egr_entry,
    input  logic                                                egr_lane_unwind_valid,
    input  pl_unwind_t                                          egr_lane_unwind,
    output logic                                                lane_egr_unwind_ready,
    output logic             [   NUM_LANES-1:0]                 lane_rsp_valid,
    output pl_rsp_req_t      [   NUM_LANES-1:0]                 lane_rsp,
    output logic             [   NUM_LANES-1:0]                 lane_kill_trip_valid,
    output pl_trip_t         [   NUM_LANES-1:0]                 lane_kill_trip,
    input  logic                                                reg_lane_req_valid,
    input  pl_table_req_t                                       reg_lane_req,
    output logic                                                lane_reg_req_ready,
    output logic                                                lane_reg_rsp_valid,
    output pl_table_rsp_t                                       lane_reg_rsp,
    output logic             [NUM_ACCOUNTS-1:0][NOTIONAL_W-1:0] lane_reg_open_buy,
    output logic             [NUM_ACCOUNTS-1:0][NOTIONAL_W-1:0] lane_reg_open_sell,
    output logic                                                lane_wdog_dropcopy,
    output logic                                                lane_wdog_refprice,
    output logic                                                lane_stats_dropcopy_applied,
    output logic                                                lane_stats_dropcopy_discarded,
    output logic                                                lane_stats_refprice_applied,
    output logic                                                lane_stats_refprice_gap,
    output logic             [   NUM_LANES-1:0]                 lane_stats_operation,
    output logic                                                lane_stats_paired,
    input  logic             [   NUM_LANES-1:0]                 wheel_lane_report_valid,
    input  logic             [   NUM_LANES-1:0][  HANDLE_W-1:0] wheel_lane_report_handle,
    input  logic             [   NUM_LANES-1:0]                 wheel_lane_report_cancel,
    output logic             [   NUM_LANES-1:0]                 lane_wheel_report_take,
    output logic             [   NUM_LANES-1:0]                 lane_wheel_unlink_valid,
    output logic             [   NUM_LANES-1:0][  HANDLE_W-1:0] lane_wheel_unlink_handle,
    output logic             [   NUM_LANES-1:0]                 lane_wheel_unlink_cancel,
    input  pl_inject_t                                          reg_lane_inject,
    output logic             [   NUM_LANES-1:0]                 lane_reg_inject_done,
    output logic             [   NUM_LANES-1:0]                 lane_mem_event_valid,
    output pl_mem_event_t    [   NUM_LANES-1:0]                 lane_mem_event,
    output logic             [   NUM_LANES-1:0]                 lane_mem_scrub_pass
);

  // ---------------------------------------------------------------------------
  // Initialization
  // ---------------------------------------------------------------------------

  logic                 init_done_q;
  logic [NUM_LANES-1:0] core_init_done;
  logic                 smp_lane_init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= &core_init_done && smp_lane_init_done && &wheel_lane_init_done;
    end
  end

  assign init_done = init_done_q;

  // ---------------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------------

  logic                                                        dc_seq_valid_s0;
  pl_dc_rec_t                                                  dc_seq_record_s0;
  logic          [          2:0]                               dc_seq_ahead_valid;
  logic          [          2:0][  HANDLE_W-1:0]               dc_seq_ahead_handle;
  logic                                                        unwind_seq_valid;
  pl_unwind_t                                                  unwind_seq_data;
  logic                                                        seq_unwind_take;
  logic                                                        table_hold_q;
  pl_table_cmd_t                                               table_command_q;
  pl_table_cmd_t                                               table_command;
  logic                                                        seq_table_take;
  logic                                                        walk_seq_valid;
  logic          [ HANDLE_W-1:0]                               walk_seq_handle;
  logic                                                        seq_walk_take;
  logic          [NUM_LANES-1:0][HANDLE_GAP-2:0]               lane_seq_busy_valid;
  logic          [NUM_LANES-1:0][HANDLE_GAP-2:0][HANDLE_W-1:0] lane_seq_busy_handle;
  logic          [NUM_LANES-1:0]                               seq_lane_valid_s0;
  pl_lane_op_t   [NUM_LANES-1:0]                               seq_lane_op_s0;

  pl_dropcopy_ingest u_dropcopy (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .init_done                    (init_done_q),
      .dropcopy_tvalid              (dropcopy_tvalid),
      .dropcopy_tready              (dropcopy_tready),
      .dropcopy_tdata               (dropcopy_tdata),
      .dropcopy_tlast               (dropcopy_tlast),
      .dc_seq_valid_s0              (dc_seq_valid_s0),
      .dc_seq_record_s0             (dc_seq_record_s0),
      .dc_seq_ahead_valid           (dc_seq_ahead_valid),
      .dc_seq_ahead_handle          (dc_seq_ahead_handle),
      .lane_wdog_dropcopy           (lane_wdog_dropcopy),
      .lane_stats_dropcopy_applied  (lane_stats_dropcopy_applied),
      .lane_stats_dropcopy_discarded(lane_stats_dropcopy_discarded)
  );

  // One unwind queue feeds both lanes
  pl_skid #(
      .WIDTH($bits(pl_unwind_t))
  ) u_unwind_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (egr_lane_unwind_valid),
      .in_ready (lane_egr_unwind_ready),
      .in_data  (egr_lane_unwind),
      .out_valid(unwind_seq_valid),
      .out_ready(seq_unwind_take),
      .out_data (unwind_seq_data)
  );

  // Offer the walk read straight from the kill controller, so a read advances at select
  assign walk_seq_valid = kill_lane_walk_valid;
  assign walk_seq_handle = kill_lane_walk_handle;
  assign lane_kill_walk_ready = seq_walk_take;

  // Decode a table command; bad indexes, ladder writes, safety-port writes, repairs of the
  // symbol table and order repairs of an entry no operation leaves fail
  always_comb begin
    logic            index_bad;
    pl_order_entry_t repair_entry;
    pl_order_entry_t free_fields;
    logic            entry_bad;
    case (reg_lane_req.table_id)
      TABLE_SLOT:   index_bad = 32'(reg_lane_req.index) >= SLOT_DEPTH;
      TABLE_SYMBOL: index_bad = 32'(reg_lane_req.index) >= SYMBOL_DEPTH;
      TABLE_ORDER:  index_bad = 32'(reg_lane_req.index) >= HANDLE_DEPTH;
      default: begin
        index_bad = 32'(reg_lane_req.index[SYMBOL_W-1:0]) >= SYMBOL_DEPTH || reg_lane_req.write;
      end
    endcase

    // Refuse a free entry with any field but its generation set
    repair_entry = order_entry_of(reg_lane_req.wdata);
    free_fields = repair_entry;
    free_fields.generation = '0;
    entry_bad = reg_lane_req.table_id == TABLE_ORDER && (order_flags_unreachable(repair_entry) ||
        (repair_entry.state == ORDER_FREE && free_fields != '0));

    table_command = '0;
    table_command.requester = reg_lane_req.requester;
    table_command.table_id = reg_lane_req.table_id;
    table_command.write = reg_lane_req.write;
    table_command.repair = reg_lane_req.write && reg_lane_req.repair;
    table_command.error = index_bad || (reg_lane_req.write && reg_lane_req.requester) ||
        (table_command.repair && (reg_lane_req.table_id == TABLE_SYMBOL || entry_bad));
    table_command.index = reg_lane_req.index;
    table_command.long_limit = reg_lane_req.wdata[31:0];
    table_command.short_limit = reg_lane_req.wdata[63:32];
    table_command.position = reg_lane_req.wdata[95:64];
    table_command.account = reg_lane_req.wdata[160+:ACCOUNT_W];
    table_command.symbol = reg_lane_req.wdata[176+:SYMBOL_W];
    table_command.band = reg_lane_req.wdata[32+:BAND_W];
    table_command.restricted = reg_lane_req.wdata[48];
    table_command.generation = reg_lane_req.wdata[224+:GEN_W];
  end

  // Hold one table command until the sequencer takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_hold_q <= 1'b0;
    end else if (seq_table_take || (!table_hold_q && reg_lane_req_valid)) begin
      table_hold_q <= !seq_table_take;
    end
  end

  always_ff @(posedge clk) begin
    if (!table_hold_q && reg_lane_req_valid) begin
      table_command_q <= table_command;
    end
  end

  assign lane_reg_req_ready = !table_hold_q;

  // Keep the data of a repair until its lane writes it. Only the desk repairs, with one
  // command in flight, so one register serves both lanes.
  logic [TABLE_DATA_W-1:0] repair_data_q;

  always_ff @(posedge clk) begin
    if (!table_hold_q && reg_lane_req_valid && table_command.repair && !table_command.error) begin
      repair_data_q <= reg_lane_req.wdata;
    end
  end

  // Never-used counters of the cores, read by the scrubbers
  logic [NUM_LANES-1:0][QUOTA_W-1:0] lane_fresh_count;

  pl_pair_sequencer #(
      .SLOT_DEPTH  (SLOT_DEPTH),
      .HANDLE_DEPTH(HANDLE_DEPTH)
  ) u_sequencer (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_done             (init_done_q),
      .cfg_seq_smp_accounts  (cfg.smp_accounts),
      .cfg_seq_scrub_interval(cfg.scrub_interval),
      .lane_seq_fresh_count  (lane_fresh_count),
      .dc_seq_valid_s0       (dc_seq_valid_s0),
      .dc_seq_record_s0      (dc_seq_record_s0),
      .dc_seq_ahead_valid    (dc_seq_ahead_valid),
      .dc_seq_ahead_handle   (dc_seq_ahead_handle),
      .unwind_seq_valid      (unwind_seq_valid),
      .unwind_seq_data       (unwind_seq_data),
      .seq_unwind_take       (seq_unwind_take),
      .table_seq_valid       (table_hold_q),
      .table_seq_command     (table_command_q),
      .seq_table_take        (seq_table_take),
      .walk_seq_valid        (walk_seq_valid),
      .walk_seq_handle       (walk_seq_handle),
      .seq_walk_take         (seq_walk_take),
      .wheel_seq_valid       (wheel_lane_report_valid),
      .wheel_seq_handle      (wheel_lane_report_handle),
      .wheel_seq_cancel      (wheel_lane_report_cancel),
      .seq_wheel_take        (lane_wheel_report_take),
      .arb_lane_valid        (arb_lane_valid),
      .arb_lane_msg          (arb_lane_msg),
      .lane_arb_pop          (lane_arb_pop),
      .lane_seq_busy_valid   (lane_seq_busy_valid),
      .lane_seq_busy_handle  (lane_seq_busy_handle),
      .seq_lane_valid_s0     (seq_lane_valid_s0),
      .seq_lane_op_s0        (seq_lane_op_s0)
  );

  // Count operations per lane and cycles with both lanes busy, leaving out scrub reads
  logic [NUM_LANES-1:0] operation_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operation_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        operation_q[l] <= seq_lane_valid_s0[l] && seq_lane_op_s0[l].source != SRC_SCRUB;
      end
    end
  end

  assign lane_stats_operation = operation_q;
  assign lane_stats_paired = &operation_q;

  // ---------------------------------------------------------------------------
  // Reference prices and symbol writes, into both symbol table copies
  // ---------------------------------------------------------------------------

  logic                              feed_sym_write;
  logic          [SYMBOL_ADDR_W-1:0] feed_sym_symbol;
  logic          [      PRICE_W-1:0] feed_sym_price;
  logic          [ SYMBOL_DEPTH-1:0] feed_sym_price_valid;
  pl_table_cmd_t                     symbol_command_s0;
  logic                              symbol_write_s0;

  pl_refprice_feed #(
      .SYMBOL_DEPTH(SYMBOL_DEPTH)
  ) u_refprice_feed (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .init_done                  (init_done_q),
      .refprice_tvalid            (refprice_tvalid),
      .refprice_tready            (refprice_tready),
      .refprice_tdata             (refprice_tdata),
      .refprice_tlast             (refprice_tlast),
      .feed_sym_write             (feed_sym_write),
      .feed_sym_symbol            (feed_sym_symbol),
      .feed_sym_price             (feed_sym_price),
      .feed_sym_price_valid       (feed_sym_price_valid),
      .lane_wdog_refprice         (lane_wdog_refprice),
      .lane_stats_refprice_applied(lane_stats_refprice_applied),
      .lane_stats_refprice_gap    (lane_stats_refprice_gap)
  );

  // A symbol write enters lane 0 and takes effect at select, so its own read and every later
  // one in either lane see it
  assign symbol_command_s0 = seq_lane_op_s0[0].payload.table_cmd.command;
  assign symbol_write_s0 = seq_lane_valid_s0[0] && seq_lane_op_s0[0].source == SRC_TABLE &&
      symbol_command_s0.table_id == TABLE_SYMBOL && symbol_command_s0.write &&
      !symbol_command_s0.error;

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------

  logic           [   NUM_LANES-1:0]                   lane_shared_valid_s3;
  pl_exp_op_e     [   NUM_LANES-1:0]                   lane_shared_op_s3;
  logic           [   NUM_LANES-1:0][   ACCOUNT_W-1:0] lane_shared_account_s3;
  logic           [   NUM_LANES-1:0]                   lane_shared_side_s3;
  logic           [   NUM_LANES-1:0][     PRICE_W-1:0] lane_shared_held_price_before_s3;
  logic           [   NUM_LANES-1:0][       QTY_W-1:0] lane_shared_held_qty_before_s3;
  logic           [   NUM_LANES-1:0][     PRICE_W-1:0] lane_shared_held_price_after_s3;
  logic           [   NUM_LANES-1:0][       QTY_W-1:0] lane_shared_held_qty_after_s3;
  logic           [   NUM_LANES-1:0]                   shared_lane_account_ok_s6;
  logic           [   NUM_PORTS-1:0]                   shared_lane_port_token;
  logic           [NUM_ACCOUNTS-1:0]                   shared_lane_account_token;
  logic           [   NUM_LANES-1:0]                   lane_shared_consume_s6;
  logic           [   NUM_LANES-1:0][      PORT_W-1:0] lane_shared_port_s6;
  logic           [   NUM_LANES-1:0][   ACCOUNT_W-1:0] lane_shared_rate_account_s6;
  logic           [   NUM_LANES-1:0]                   lane_shared_commit_s7;
  logic           [   NUM_LANES-1:0]                   lane_smp_read_s1;
  logic           [   NUM_LANES-1:0][    SYMBOL_W-1:0] lane_smp_symbol_s2;
  logic           [   NUM_LANES-1:0]                   lane_smp_check_s6;
  pl_smp_update_t [   NUM_LANES-1:0]                   lane_smp_update_s6;
  logic           [   NUM_LANES-1:0]                   smp_lane_cross_s6;
  logic           [   NUM_LANES-1:0]                   smp_lane_depth_s6;
  logic           [   NUM_LANES-1:0]                   lane_smp_commit_s7;
  logic           [   NUM_LANES-1:0]                   lane_smp_view_side_s7;
  logic           [   NUM_LANES-1:0]                   lane_smp_view_counts_s7;
  logic           [   NUM_LANES-1:0][TABLE_DATA_W-1:0] smp_lane_view_s7;
  logic           [   NUM_LANES-1:0][NUM_SESSIONS-1:0] core_gate_request;
  logic           [   NUM_LANES-1:0]                   core_walk_done;
  logic           [   NUM_LANES-1:0]                   core_walk_left;
  logic           [   NUM_LANES-1:0]                   core_walk_sent;
  logic           [   NUM_LANES-1:0][   SESSION_W-1:0] core_walk_session;
  logic           [   NUM_LANES-1:0]                   core_reg_rsp_valid;
  pl_table_rsp_t  [   NUM_LANES-1:0]                   core_reg_rsp;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    pl_lane_core #(
        .LANE        (l),
        .SLOT_DEPTH  (SLOT_DEPTH),
        .SYMBOL_DEPTH(SYMBOL_DEPTH),
        .HANDLE_DEPTH(HANDLE_DEPTH)
    ) u_core (
        .clk                             (clk),
        .rst_n                           (rst_n),
        .tod                             (tod),
        .cfg                             (cfg),
        .kill_state                      (kill_state),
        .core_init_done                  (core_init_done[l]),
        .seq_lane_valid_s0               (seq_lane_valid_s0[l]),
        .seq_lane_op_s0                  (seq_lane_op_s0[l]),
        .lane_seq_busy_valid             (lane_seq_busy_valid[l]),
        .lane_seq_busy_handle            (lane_seq_busy_handle[l]),
        .feed_sym_write                  (feed_sym_write),
        .feed_sym_symbol                 (feed_sym_symbol),
        .feed_sym_price                  (feed_sym_price),
        .feed_sym_price_valid            (feed_sym_price_valid),
        .lane_sym_write_s0               (symbol_write_s0),
        .lane_sym_write_symbol_s0        (symbol_command_s0.index[SYMBOL_W-1:0]),
        .lane_sym_band_s0                (symbol_command_s0.band),
        .lane_sym_restricted_s0          (symbol_command_s0.restricted),
        .lane_fresh_count                (lane_fresh_count[l]),
        .lane_shared_valid_s3            (lane_shared_valid_s3[l]),
        .lane_shared_op_s3               (lane_shared_op_s3[l]),
        .lane_shared_account_s3          (lane_shared_account_s3[l]),
        .lane_shared_side_s3             (lane_shared_side_s3[l]),
        .lane_shared_held_price_before_s3(lane_shared_held_price_before_s3[l]),
        .lane_shared_held_qty_before_s3  (lane_shared_held_qty_before_s3[l]),
        .lane_shared_held_price_after_s3 (lane_shared_held_price_after_s3[l]),
        .lane_shared_held_qty_after_s3   (lane_shared_held_qty_after_s3[l]),
        .shared_lane_account_ok_s6       (shared_lane_account_ok_s6[l]),
        .shared_lane_port_token          (shared_lane_port_token),
        .shared_lane_account_token       (shared_lane_account_token),
        .lane_shared_consume_s6          (lane_shared_consume_s6[l]),
        .lane_shared_port_s6             (lane_shared_port_s6[l]),
        .lane_shared_rate_account_s6     (lane_shared_rate_account_s6[l]),
        .lane_shared_commit_s7           (lane_shared_commit_s7[l]),
        .lane_smp_read_s1                (lane_smp_read_s1[l]),
        .lane_smp_symbol_s2              (lane_smp_symbol_s2[l]),
        .lane_smp_check_s6               (lane_smp_check_s6[l]),
        .lane_smp_update_s6              (lane_smp_update_s6[l]),
        .smp_lane_cross_s6               (smp_lane_cross_s6[l]),
        .smp_lane_depth_s6               (smp_lane_depth_s6[l]),
        .lane_smp_commit_s7              (lane_smp_commit_s7[l]),
        .lane_smp_view_side_s7           (lane_smp_view_side_s7[l]),
        .lane_smp_view_counts_s7         (lane_smp_view_counts_s7[l]),
        .smp_lane_view_s7                (smp_lane_view_s7[l]),
        .kill_lane_walked                (kill_lane_walked),
        .lane_arb_gate_request           (core_gate_request[l]),
        .arb_lane_gate_grant             (arb_lane_gate_grant),
        .lane_kill_walk_done             (core_walk_done[l]),
        .lane_kill_walk_left             (core_walk_left[l]),
        .lane_kill_walk_sent             (core_walk_sent[l]),
        .lane_kill_walk_session          (core_walk_session[l]),
        .lane_egr_valid                  (lane_egr_valid[l]),
        .lane_egr_entry                  (lane_egr_entry[l]),
        .lane_rsp_valid                  (lane_rsp_valid[l]),
        .lane_rsp                        (lane_rsp[l]),
        .lane_arb_credit_valid           (lane_arb_credit_valid[l]),
        .lane_arb_credit_session         (lane_arb_credit_session[l]),
        .lane_kill_trip_valid            (lane_kill_trip_valid[l]),
        .lane_kill_trip                  (lane_kill_trip[l]),
        .lane_reg_rsp_valid              (core_reg_rsp_valid[l]),
        .lane_reg_rsp                    (core_reg_rsp[l]),
        .lane_wheel_unlink_valid         (lane_wheel_unlink_valid[l]),
        .lane_wheel_unlink_handle        (lane_wheel_unlink_handle[l]),
        .lane_wheel_unlink_cancel        (lane_wheel_unlink_cancel[l]),
        .lane_inject                     (reg_lane_inject),
        .lane_inject_done                (lane_reg_inject_done[l]),
        .lane_repair_data                (repair_data_q),
        .lane_mem_event_valid            (lane_mem_event_valid[l]),
        .lane_mem_event                  (lane_mem_event[l]),
        .lane_mem_scrub_pass             (lane_mem_scrub_pass[l])
    );
  end

  // ---------------------------------------------------------------------------
  // Shared account and port state, self-match ladders
  // ---------------------------------------------------------------------------

  pl_lane_shared u_shared (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .cfg                             (cfg),
      .lane_shared_valid_s3            (lane_shared_valid_s3),
      .lane_shared_op_s3               (lane_shared_op_s3),
      .lane_shared_account_s3          (lane_shared_account_s3),
      .lane_shared_side_s3             (lane_shared_side_s3),
      .lane_shared_held_price_before_s3(lane_shared_held_price_before_s3),
      .lane_shared_held_qty_before_s3  (lane_shared_held_qty_before_s3),
      .lane_shared_held_price_after_s3 (lane_shared_held_price_after_s3),
      .lane_shared_held_qty_after_s3   (lane_shared_held_qty_after_s3),
      .shared_lane_account_ok_s6       (shared_lane_account_ok_s6),
      .lane_shared_consume_s6          (lane_shared_consume_s6),
      .lane_shared_port_s6             (lane_shared_port_s6),
      .lane_shared_rate_account_s6     (lane_shared_rate_account_s6),
      .shared_lane_port_token          (shared_lane_port_token),
      .shared_lane_account_token       (shared_lane_account_token),
      .lane_shared_commit_s7           (lane_shared_commit_s7),
      .shared_reg_open_buy             (lane_reg_open_buy),
      .shared_reg_open_sell            (lane_reg_open_sell)
  );

  pl_smp #(
      .SYMBOL_DEPTH(SYMBOL_DEPTH),
      .SMP_LEVELS  (SMP_LEVELS)
  ) u_smp (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .smp_lane_init_done     (smp_lane_init_done),
      .lane_smp_read_s1       (lane_smp_read_s1),
      .lane_smp_symbol_s2     (lane_smp_symbol_s2),
      .lane_smp_check_s6      (lane_smp_check_s6),
      .lane_smp_update_s6     (lane_smp_update_s6),
      .smp_lane_cross_s6      (smp_lane_cross_s6),
      .smp_lane_depth_s6      (smp_lane_depth_s6),
      .lane_smp_commit_s7     (lane_smp_commit_s7),
      .lane_smp_view_side_s7  (lane_smp_view_side_s7),
      .lane_smp_view_counts_s7(lane_smp_view_counts_s7),
      .smp_lane_view_s7       (smp_lane_view_s7)
  );

  // ---------------------------------------------------------------------------
  // Walk and table responses, one lane at a time
  // ---------------------------------------------------------------------------

  logic [QUOTA_W-1:0] fresh_most;

  // At most one walk read and one table command are in the lanes per cycle
  always_comb begin
    lane_arb_gate_request = '0;
    lane_kill_walk_done = 1'b0;
    lane_kill_walk_left = 1'b0;
    lane_kill_walk_sent = 1'b0;
    lane_kill_walk_session = '0;
    lane_reg_rsp_valid = 1'b0;
    lane_reg_rsp = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      lane_arb_gate_request |= core_gate_request[l];
      lane_kill_walk_done |= core_walk_done[l];
      lane_kill_walk_left |= core_walk_left[l];
      lane_kill_walk_sent |= core_walk_sent[l];
      if (core_walk_done[l]) begin
        lane_kill_walk_session = core_walk_session[l];
      end
      lane_reg_rsp_valid |= core_reg_rsp_valid[l];
      if (core_reg_rsp_valid[l]) begin
        lane_reg_rsp = core_reg_rsp[l];
      end
    end
  end

  // Walk range: every handle at or above it is unused in its own lane
  assign fresh_most = (lane_fresh_count[1] > lane_fresh_count[0]) ? lane_fresh_count[1] :
      lane_fresh_count[0];
  assign lane_kill_handle_count = (HANDLE_W + 1)'({fresh_most, 1'b0});

endmodule
