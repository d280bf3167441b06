// Check lane

module pl_lane
  import pl_pkg::*;
  import pl_lane_pkg::*;
#(
    parameter int unsigned SLOT_DEPTH   = NUM_SLOTS,
    parameter int unsigned SYMBOL_DEPTH = NUM_SYMBOLS,
    parameter int unsigned HANDLE_DEPTH = NUM_HANDLES,
    parameter int unsigned SMP_LEVELS   = NUM_SMP_LEVELS
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic             [       TOD_W-1:0]                 tod,
    input  pl_cfg_t                                             cfg,
    input  pl_kill_state_t                                      kill_state,
    output logic                                                init_done,
    input  logic                                                wheel_lane_init_done,
    input  logic             [NUM_SESSIONS-1:0]                 arb_lane_valid,
    input  pl_msg_t          [NUM_SESSIONS-1:0]                 arb_lane_msg,
    output logic             [NUM_SESSIONS-1:0]                 lane_arb_pop,
    output logic                                                lane_arb_credit_valid,
    output logic             [   SESSION_W-1:0]                 lane_arb_credit_session,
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
    output logic                                                lane_egr_valid,
    output pl_egress_entry_t                                    lane_egr_entry,
    input  logic                                                egr_lane_unwind_valid,
    input  pl_unwind_t                                          egr_lane_unwind,
    output logic                                                lane_egr_unwind_ready,
    output logic                                                lane_rsp_valid,
    output pl_rsp_req_t                                         lane_rsp,
    output logic                                                lane_kill_trip_valid,
    output pl_trip_t                                            lane_kill_trip,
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
    input  logic                                                wheel_lane_report_valid,
    input  logic             [    HANDLE_W-1:0]                 wheel_lane_report_handle,
    input  logic                                                wheel_lane_report_cancel,
    output logic                                                lane_wheel_report_take,
    output logic                                                lane_wheel_unlink_valid,
    output logic             [    HANDLE_W-1:0]                 lane_wheel_unlink_handle,
    output logic                                                lane_wheel_unlink_cancel
);

  // ---------------------------------------------------------------------------
  // Token epoch and initialization
  // ---------------------------------------------------------------------------

  logic [EPOCH_W-1:0] epoch;
  logic               init_done_q;
  logic               exp_lane_init_done;
  logic               sym_lane_init_done;
  logic               smp_lane_init_done;

  // Take the epoch from its register
  assign epoch = cfg.epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= exp_lane_init_done && sym_lane_init_done && smp_lane_init_done &&
          wheel_lane_init_done;
    end
  end

  assign init_done = init_done_q;

  // ---------------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------------

  logic                                         dc_seq_valid_s0;
  pl_dc_rec_t                                   dc_seq_record_s0;
  logic          [           2:0]               dc_seq_ahead_valid;
  logic          [           2:0][HANDLE_W-1:0] dc_seq_ahead_handle;
  logic                                         unwind_seq_valid;
  pl_unwind_t                                   unwind_seq_data;
  logic                                         seq_unwind_take;
  logic                                         table_hold_q;
  pl_table_cmd_t                                table_command_q;
  pl_table_cmd_t                                table_command;
  logic                                         seq_table_take;
  logic                                         walk_seq_valid;
  logic          [  HANDLE_W-1:0]               walk_seq_handle;
  logic                                         seq_walk_take;
  logic          [HANDLE_GAP-2:0]               lane_seq_busy_valid;
  logic          [HANDLE_GAP-2:0][HANDLE_W-1:0] lane_seq_busy_handle;
  logic                                         seq_lane_valid_s0;
  pl_lane_op_t                                  seq_lane_op_s0;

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

  pl_skid #(
      .WIDTH(HANDLE_W)
  ) u_walk_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (kill_lane_walk_valid),
      .in_ready (lane_kill_walk_ready),
      .in_data  (kill_lane_walk_handle),
      .out_valid(walk_seq_valid),
      .out_ready(seq_walk_take),
      .out_data (walk_seq_handle)
  );

  // Decode a table command; bad indexes, ladder writes and safety-port writes fail
  always_comb begin
    logic index_bad;
    case (reg_lane_req.table_id)
      TABLE_SLOT:   index_bad = 32'(reg_lane_req.index) >= SLOT_DEPTH;
      TABLE_SYMBOL: index_bad = 32'(reg_lane_req.index) >= SYMBOL_DEPTH;
      TABLE_ORDER:  index_bad = 32'(reg_lane_req.index) >= HANDLE_DEPTH;
      default: begin
        index_bad = 32'(reg_lane_req.index[SYMBOL_W-1:0]) >= SYMBOL_DEPTH || reg_lane_req.write;
      end
    endcase
    table_command = '0;
    table_command.requester = reg_lane_req.requester;
    table_command.table_id = reg_lane_req.table_id;
    table_command.write = reg_lane_req.write;
    table_command.error = index_bad || (reg_lane_req.write && reg_lane_req.requester);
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

  pl_lane_sequencer u_sequencer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done           (init_done_q),
      .dc_seq_valid_s0     (dc_seq_valid_s0),
      .dc_seq_record_s0    (dc_seq_record_s0),
      .dc_seq_ahead_valid  (dc_seq_ahead_valid),
      .dc_seq_ahead_handle (dc_seq_ahead_handle),
      .unwind_seq_valid    (unwind_seq_valid),
      .unwind_seq_data     (unwind_seq_data),
      .seq_unwind_take     (seq_unwind_take),
      .table_seq_valid     (table_hold_q),
      .table_seq_command   (table_command_q),
      .seq_table_take      (seq_table_take),
      .walk_seq_valid      (walk_seq_valid),
      .walk_seq_handle     (walk_seq_handle),
      .seq_walk_take       (seq_walk_take),
      .wheel_seq_valid     (wheel_lane_report_valid),
      .wheel_seq_handle    (wheel_lane_report_handle),
      .wheel_seq_cancel    (wheel_lane_report_cancel),
      .seq_wheel_take      (lane_wheel_report_take),
      .arb_lane_valid      (arb_lane_valid),
      .arb_lane_msg        (arb_lane_msg),
      .lane_arb_pop        (lane_arb_pop),
      .lane_seq_busy_valid (lane_seq_busy_valid),
      .lane_seq_busy_handle(lane_seq_busy_handle),
      .seq_lane_valid_s0   (seq_lane_valid_s0),
      .seq_lane_op_s0      (seq_lane_op_s0)
  );

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------

  localparam int unsigned STAGES = 8;

  logic        [STAGES-1:1] valid_q;
  pl_lane_op_t              op_q    [1:STAGES-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:1], seq_lane_valid_s0};
    end
  end

  for (genvar s = 1; s < STAGES; s++) begin : g_op
    logic advance;

    if (s == 1) begin : g_first
      assign advance = seq_lane_valid_s0;
    end else begin : g_next
      assign advance = valid_q[s-1];
    end

    if (s == 1) begin : g_load
      always_ff @(posedge clk) begin
        if (advance) begin
          op_q[s] <= seq_lane_op_s0;
        end
      end
    end else begin : g_shift
      always_ff @(posedge clk) begin
        if (advance) begin
          op_q[s] <= op_q[s-1];
        end
      end
    end
  end

  // Handles in flight, which a later operation on the same handle must wait for
  for (genvar s = 1; s < HANDLE_GAP; s++) begin : g_busy
    assign lane_seq_busy_valid[s-1]  = valid_q[s] && op_q[s].uses_handle;
    assign lane_seq_busy_handle[s-1] = op_q[s].handle;
  end

  // ---------------------------------------------------------------------------
  // S0: entry and symbol reads
  // ---------------------------------------------------------------------------

  logic                         symbol_write_s0;
  logic          [SYMBOL_W-1:0] symbol_s1;
  pl_table_cmd_t                command_s0;
  logic          [ PRICE_W-1:0] sym_lane_price_s2;
  logic          [  BAND_W-1:0] sym_lane_band_s2;
  logic                         sym_lane_restricted_s2;
  logic                         sym_lane_price_valid_s2;

  assign command_s0 = seq_lane_op_s0.payload.table_cmd.command;

  // A symbol write takes effect at select, so its own read and every later one see it
  assign symbol_write_s0 = seq_lane_valid_s0 && seq_lane_op_s0.source == SRC_TABLE &&
      command_s0.table_id == TABLE_SYMBOL && command_s0.write && !command_s0.error;

  // Read the symbol a cycle after select, price and valid bit in the same cycle
  assign symbol_s1 = (op_q[1].source == SRC_TABLE) ?
      op_q[1].payload.table_cmd.command.index[SYMBOL_W-1:0] : op_q[1].payload.msg.symbol;

  pl_symbol_table #(
      .SYMBOL_DEPTH(SYMBOL_DEPTH)
  ) u_symbol_table (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .init_done                  (init_done_q),
      .sym_lane_init_done         (sym_lane_init_done),
      .refprice_tvalid            (refprice_tvalid),
      .refprice_tready            (refprice_tready),
      .refprice_tdata             (refprice_tdata),
      .refprice_tlast             (refprice_tlast),
      .lane_sym_read_s1           (valid_q[1]),
      .lane_sym_symbol_s1         (symbol_s1),
      .lane_sym_write_s0          (symbol_write_s0),
      .lane_sym_write_symbol_s0   (command_s0.index[SYMBOL_W-1:0]),
      .lane_sym_band_s0           (command_s0.band),
      .lane_sym_restricted_s0     (command_s0.restricted),
      .sym_lane_price_s2          (sym_lane_price_s2),
      .sym_lane_band_s2           (sym_lane_band_s2),
      .sym_lane_restricted_s2     (sym_lane_restricted_s2),
      .sym_lane_price_valid_s2    (sym_lane_price_valid_s2),
      .lane_wdog_refprice         (lane_wdog_refprice),
      .lane_stats_refprice_applied(lane_stats_refprice_applied),
      .lane_stats_refprice_gap    (lane_stats_refprice_gap)
  );

  // ---------------------------------------------------------------------------
  // Order table
  // ---------------------------------------------------------------------------

  pl_order_entry_t                    ord_lane_entry_s1;
  logic                               entry_write_s7;
  logic            [    HANDLE_W-1:0] entry_handle_s7;
  pl_order_entry_t                    entry_final_s7;
  logic                               entry_write_s8_q;
  logic            [    HANDLE_W-1:0] entry_handle_s8_q;
  pl_order_entry_t                    entry_final_s8_q;
  logic                               ord_lane_free_valid_s6;
  pl_free_handle_t                    ord_lane_free_handle_s6;
  logic            [   NUM_PORTS-1:0] ord_lane_quota_full_s6;
  logic            [     QUOTA_W-1:0] ord_lane_fresh_count;
  logic                               decide_commit_s6;
  pl_reason_e                         decide_reason_s6;
  logic                               decide_allocate_s6;
  logic                               decide_consume_s6;
  logic                               decide_release_s6;
  logic                               decide_trip_s6;
  pl_trip_t                           decide_trip_record_s6;
  pl_free_handle_t                    release_handle_s6;
  pl_order_entry_t                    before_s6;
  logic            [   NUM_PORTS-1:0] rate_lane_port_token;
  logic            [NUM_ACCOUNTS-1:0] rate_lane_account_token;

  pl_order_table #(
      .HANDLE_DEPTH(HANDLE_DEPTH)
  ) u_order_table (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cfg                       (cfg),
      .lane_ord_read_s0          (seq_lane_valid_s0),
      .lane_ord_handle_s0        (seq_lane_op_s0.handle),
      .ord_lane_entry_s1         (ord_lane_entry_s1),
      .lane_ord_write_s7         (entry_write_s7),
      .lane_ord_handle_s7        (entry_handle_s7),
      .lane_ord_entry_s7         (entry_final_s7),
      .ord_lane_free_valid_s6    (ord_lane_free_valid_s6),
      .ord_lane_free_handle_s6   (ord_lane_free_handle_s6),
      .lane_ord_allocate_s6      (decide_allocate_s6),
      .lane_ord_allocate_port_s6 (op_q[6].payload.msg.port),
      .lane_ord_release_s6       (decide_release_s6),
      .lane_ord_release_handle_s6(release_handle_s6),
      .lane_ord_release_port_s6  (before_s6.port),
      .ord_lane_quota_full_s6    (ord_lane_quota_full_s6),
      .ord_lane_fresh_count      (ord_lane_fresh_count)
  );

  // ---------------------------------------------------------------------------
  // S1: newest entry, static checks
  // ---------------------------------------------------------------------------

  pl_order_entry_t entry_s1;
  pl_order_entry_t entry_s2_q;
  logic            s1_hit_s7;
  logic            s1_hit_s8;

  // Take entries written in the read cycle (S8) or being written now (S7)
  assign s1_hit_s7 = entry_write_s7 && entry_handle_s7 == op_q[1].handle;
  assign s1_hit_s8 = entry_write_s8_q && entry_handle_s8_q == op_q[1].handle;
  assign entry_s1  = s1_hit_s7 ? entry_final_s7 : s1_hit_s8 ? entry_final_s8_q : ord_lane_entry_s1;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      entry_s2_q <= entry_s1;
    end
  end

  logic          [SYMBOL_W-1:0] smp_symbol_s1;
  pl_msg_t                      msg_s1;
  pl_table_cmd_t                command_s1;

  assign msg_s1 = op_q[1].payload.msg;
  assign command_s1 = op_q[1].payload.table_cmd.command;

  // Read the message's symbol for an order, the index for a ladder read, else the entry's
  always_comb begin
    smp_symbol_s1 = entry_s1.symbol;
    if (op_q[1].source == SRC_MESSAGE &&
        (msg_s1.mtype == MSG_NEW || msg_s1.mtype == MSG_REPLACE)) begin
      smp_symbol_s1 = msg_s1.symbol;
    end else if (op_q[1].source == SRC_TABLE && command_s1.table_id == TABLE_SMP) begin
      smp_symbol_s1 = command_s1.index[SYMBOL_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // S2: symbol data, static checks
  // ---------------------------------------------------------------------------

  logic       [63:0] symbol_view_s2;
  logic       [63:0] symbol_view_q         [3:STAGES-1];
  logic              s2_is_order;
  pl_reason_e        static_lane_reason_s6;

  assign s2_is_order = op_q[2].source == SRC_MESSAGE &&
      (op_q[2].payload.msg.mtype == MSG_NEW || op_q[2].payload.msg.mtype == MSG_REPLACE);

  pl_static_check u_static_check (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cfg                      (cfg),
      .lane_static_valid_s2     (valid_q[2]),
      .lane_static_order_s2     (s2_is_order),
      .lane_static_price_s2     (op_q[2].payload.msg.price),
      .lane_static_qty_s2       (op_q[2].payload.msg.quantity),
      .lane_static_account_s2   (op_q[2].payload.msg.account),
      .sym_static_price_s2      (sym_lane_price_s2),
      .sym_static_band_s2       (sym_lane_band_s2),
      .sym_static_restricted_s2 (sym_lane_restricted_s2),
      .sym_static_price_valid_s2(sym_lane_price_valid_s2),
      .static_lane_reason_s6    (static_lane_reason_s6)
  );

  // Symbol table readback
  always_comb begin
    symbol_view_s2 = '0;
    symbol_view_s2[PRICE_W-1:0] = sym_lane_price_s2;
    symbol_view_s2[32+:BAND_W] = sym_lane_band_s2;
    symbol_view_s2[48] = sym_lane_restricted_s2;
    symbol_view_s2[49] = sym_lane_price_valid_s2;
  end

  for (genvar s = 3; s < STAGES; s++) begin : g_symbol_view
    always_ff @(posedge clk) begin
      if (valid_q[s-1] && op_q[s-1].source == SRC_TABLE) begin
        symbol_view_q[s] <= (s == 3) ? symbol_view_s2 : symbol_view_q[s-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // S2: entry exact, order match
  // ---------------------------------------------------------------------------

  pl_order_entry_t entry_s2;
  logic            s2_hit_s6;
  logic            s2_hit_s7;
  logic            allocated_s3_q;
  pl_order_entry_t final_s6_q;

  // The operation five ahead has decided, and a record four ahead is settled
  assign s2_hit_s7 = entry_write_s7 && entry_handle_s7 == op_q[2].handle;
  assign s2_hit_s6 = valid_q[6] && op_q[6].source == SRC_DROPCOPY &&
      op_q[6].handle == op_q[2].handle;
  assign entry_s2 = s2_hit_s7 ? entry_final_s7 : s2_hit_s6 ? final_s6_q : entry_s2_q;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      allocated_s3_q <= QUOTA_W'(op_q[2].handle) < ord_lane_fresh_count;
    end
  end

  // Walk reads: gate credit, commit and report
  logic walk_lane_commit_s6;

  pl_lane_walk u_walk (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .kill_lane_walked      (kill_lane_walked),
      .lane_walk_valid_s2    (valid_q[2] && op_q[2].source == SRC_WALK),
      .lane_walk_entry_s2    (entry_s2),
      .lane_arb_gate_request (lane_arb_gate_request),
      .arb_lane_gate_grant   (arb_lane_gate_grant),
      .walk_lane_commit_s6   (walk_lane_commit_s6),
      .lane_kill_walk_done   (lane_kill_walk_done),
      .lane_kill_walk_left   (lane_kill_walk_left),
      .lane_kill_walk_sent   (lane_kill_walk_sent),
      .lane_kill_walk_session(lane_kill_walk_session)
  );

  assign lane_kill_handle_count = ord_lane_fresh_count;

  logic                            match_exp_valid_s3;
  pl_exp_op_e                      match_exp_op_s3;
  logic            [   SLOT_W-1:0] match_exp_slot_s3;
  logic            [ACCOUNT_W-1:0] match_exp_account_s3;
  logic                            match_exp_side_s3;
  logic            [ SYMBOL_W-1:0] match_exp_symbol_s3;
  logic            [  PRICE_W-1:0] match_exp_price_before_s3;
  logic            [    QTY_W-1:0] match_exp_qty_before_s3;
  logic            [  PRICE_W-1:0] match_exp_price_after_s3;
  logic            [    QTY_W-1:0] match_exp_qty_after_s3;
  logic            [    QTY_W-1:0] match_exp_fill_s3;
  logic                            match_lane_known_s3;
  pl_reason_e                      match_lane_reason_s4;
  pl_cause_e                       match_lane_cause_s4;
  logic                            match_lane_release_ok_s4;
  logic                            match_lane_frees_s4;
  pl_order_entry_t                 match_lane_before_s4;
  pl_order_entry_t                 match_lane_after_s4;
  pl_order_entry_t                 match_lane_final_s4;
  logic                            match_lane_remove_price_s4;
  logic                            match_lane_remove_new_price_s4;
  logic                            match_lane_same_price_s4;

  pl_order_match #(
      .HANDLE_DEPTH(HANDLE_DEPTH)
  ) u_order_match (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .epoch                         (epoch),
      .ord_match_fresh_count         (ord_lane_fresh_count),
      .lane_match_valid_s2           (valid_q[2]),
      .lane_match_op_s2              (op_q[2]),
      .lane_match_entry_s2           (entry_s2),
      .match_exp_valid_s3            (match_exp_valid_s3),
      .match_exp_op_s3               (match_exp_op_s3),
      .match_exp_slot_s3             (match_exp_slot_s3),
      .match_exp_account_s3          (match_exp_account_s3),
      .match_exp_side_s3             (match_exp_side_s3),
      .match_exp_symbol_s3           (match_exp_symbol_s3),
      .match_exp_price_before_s3     (match_exp_price_before_s3),
      .match_exp_qty_before_s3       (match_exp_qty_before_s3),
      .match_exp_price_after_s3      (match_exp_price_after_s3),
      .match_exp_qty_after_s3        (match_exp_qty_after_s3),
      .match_exp_fill_s3             (match_exp_fill_s3),
      .match_lane_known_s3           (match_lane_known_s3),
      .match_lane_reason_s4          (match_lane_reason_s4),
      .match_lane_cause_s4           (match_lane_cause_s4),
      .match_lane_release_ok_s4      (match_lane_release_ok_s4),
      .match_lane_frees_s4           (match_lane_frees_s4),
      .match_lane_before_s4          (match_lane_before_s4),
      .match_lane_after_s4           (match_lane_after_s4),
      .match_lane_final_s4           (match_lane_final_s4),
      .match_lane_remove_price_s4    (match_lane_remove_price_s4),
      .match_lane_remove_new_price_s4(match_lane_remove_new_price_s4),
      .match_lane_same_price_s4      (match_lane_same_price_s4)
  );

  // ---------------------------------------------------------------------------
  // S3: exposure request
  // ---------------------------------------------------------------------------

  logic          exp_lane_owner_ok_s6;
  logic          exp_lane_slot_ok_s6;
  logic          exp_lane_account_ok_s6;
  logic          commit_s7_q;
  pl_slot_view_t exp_lane_slot_s7;
  pl_table_cmd_t command_s3;
  logic          known_s4_q;
  logic          allocated_s4_q;

  assign command_s3 = op_q[3].payload.table_cmd.command;

  pl_exposure #(
      .SLOT_DEPTH(SLOT_DEPTH)
  ) u_exposure (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .cfg                          (cfg),
      .exp_lane_init_done           (exp_lane_init_done),
      .lane_exp_valid_s3            (match_exp_valid_s3),
      .lane_exp_op_s3               (match_exp_op_s3),
      .lane_exp_slot_s3             (match_exp_slot_s3),
      .lane_exp_account_s3          (match_exp_account_s3),
      .lane_exp_side_s3             (match_exp_side_s3),
      .lane_exp_symbol_s3           (match_exp_symbol_s3),
      .lane_exp_held_price_before_s3(match_exp_price_before_s3),
      .lane_exp_held_qty_before_s3  (match_exp_qty_before_s3),
      .lane_exp_held_price_after_s3 (match_exp_price_after_s3),
      .lane_exp_held_qty_after_s3   (match_exp_qty_after_s3),
      .lane_exp_fill_s3             (match_exp_fill_s3),
      .lane_exp_long_limit_s3       (command_s3.long_limit),
      .lane_exp_short_limit_s3      (command_s3.short_limit),
      .lane_exp_position_s3         (command_s3.position),
      .exp_lane_owner_ok_s6         (exp_lane_owner_ok_s6),
      .exp_lane_slot_ok_s6          (exp_lane_slot_ok_s6),
      .exp_lane_account_ok_s6       (exp_lane_account_ok_s6),
      .lane_exp_commit_s7           (commit_s7_q),
      .exp_lane_slot_s7             (exp_lane_slot_s7),
      .exp_lane_open_buy            (lane_reg_open_buy),
      .exp_lane_open_sell           (lane_reg_open_sell)
  );

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      known_s4_q     <= match_lane_known_s3;
      allocated_s4_q <= allocated_s3_q;
    end
  end

  // ---------------------------------------------------------------------------
  // S4 and S5: carry results to the decision
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic            known;
    logic            allocated;
    pl_reason_e      order_reason;
    pl_cause_e       cause;
    logic            release_ok;
    logic            frees;
    pl_order_entry_t entry_before;
    pl_order_entry_t entry_after;
    logic            remove_price;
    logic            remove_new_price;
    logic            same_price;
  } result_t;

  result_t         result_s4;
  result_t         result_s5_q;
  result_t         result_s6_q;
  pl_order_entry_t final_s5_q;

  assign result_s4 = '{
          known: known_s4_q,
          allocated: allocated_s4_q,
          order_reason: match_lane_reason_s4,
          cause: match_lane_cause_s4,
          release_ok: match_lane_release_ok_s4,
          frees: match_lane_frees_s4,
          entry_before: match_lane_before_s4,
          entry_after: match_lane_after_s4,
          remove_price: match_lane_remove_price_s4,
          remove_new_price: match_lane_remove_new_price_s4,
          same_price: match_lane_same_price_s4
      };

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      result_s5_q <= result_s4;
      final_s5_q  <= match_lane_final_s4;
    end
    if (valid_q[5]) begin
      result_s6_q <= result_s5_q;
      final_s6_q  <= final_s5_q;
    end
  end

  assign before_s6 = result_s6_q.entry_before;

  // ---------------------------------------------------------------------------
  // S6: self-match check and ladder update
  // ---------------------------------------------------------------------------

  pl_msg_t                            msg_s6;
  logic                               order_s6;
  logic                               participate_s6;
  logic                               lane_smp_check_s6;
  pl_smp_update_t                     lane_smp_update_s6;
  logic                               smp_lane_cross_s6;
  logic                               smp_lane_depth_s6;
  pl_order_entry_t                    after_s6;
  pl_table_cmd_t                      command_s7;
  logic            [TABLE_DATA_W-1:0] smp_lane_view_s7;

  assign msg_s6 = op_q[6].payload.msg;
  assign order_s6 = valid_q[6] && op_q[6].source == SRC_MESSAGE &&
      (msg_s6.mtype == MSG_NEW || msg_s6.mtype == MSG_REPLACE);

  // Sample participation from the register itself, once, for the check and the flags
  assign participate_s6 = cfg.smp_accounts[msg_s6.account];
  assign lane_smp_check_s6 = order_s6 && participate_s6;

  // An admitted order adds its price; an answer, unwind or release removes the entry's own
  always_comb begin
    lane_smp_update_s6 = '0;
    if (op_q[6].source == SRC_MESSAGE) begin
      lane_smp_update_s6.insert = lane_smp_check_s6 &&
          (msg_s6.mtype == MSG_NEW || !result_s6_q.same_price);
      lane_smp_update_s6.side = msg_s6.side;
      lane_smp_update_s6.insert_price = msg_s6.price;
    end else begin
      lane_smp_update_s6.remove_price = result_s6_q.remove_price;
      lane_smp_update_s6.remove_new_price = result_s6_q.remove_new_price;
      lane_smp_update_s6.side = result_s6_q.entry_before.side;
      lane_smp_update_s6.price = result_s6_q.entry_before.price;
      lane_smp_update_s6.new_price = result_s6_q.entry_before.new_price;
    end
  end

  // Check against the ladders, apply the committed update and read a ladder back
  assign command_s7 = op_q[7].payload.table_cmd.command;

  pl_smp #(
      .SYMBOL_DEPTH(SYMBOL_DEPTH),
      .SMP_LEVELS  (SMP_LEVELS)
  ) u_smp (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .smp_lane_init_done     (smp_lane_init_done),
      .lane_smp_read_s1       (valid_q[1]),
      .lane_smp_symbol_s1     (smp_symbol_s1),
      .lane_smp_check_s6      (lane_smp_check_s6),
      .lane_smp_update_s6     (lane_smp_update_s6),
      .smp_lane_cross_s6      (smp_lane_cross_s6),
      .smp_lane_depth_s6      (smp_lane_depth_s6),
      .lane_smp_commit_s7     (commit_s7_q),
      .lane_smp_view_side_s7  (command_s7.index[SMP_INDEX_SIDE_BIT]),
      .lane_smp_view_counts_s7(command_s7.index[SMP_INDEX_COUNTS_BIT]),
      .smp_lane_view_s7       (smp_lane_view_s7)
  );

  // Set the tracked flags of an admitted message
  always_comb begin
    after_s6 = result_s6_q.entry_after;
    if (order_s6 && msg_s6.mtype == MSG_NEW) begin
      after_s6.price_tracked = lane_smp_update_s6.insert;
    end else if (order_s6) begin
      after_s6.new_price_tracked = lane_smp_update_s6.insert;
    end
  end

  // ---------------------------------------------------------------------------
  // S6: decision
  // ---------------------------------------------------------------------------

  pl_lane_decision u_decision (
      .cfg                    (cfg),
      .kill_state             (kill_state),
      .lane_valid_s6          (valid_q[6]),
      .lane_op_s6             (op_q[6]),
      .lane_before_s6         (result_s6_q.entry_before),
      .lane_known_s6          (result_s6_q.known),
      .lane_static_reason_s6  (static_lane_reason_s6),
      .lane_order_reason_s6   (result_s6_q.order_reason),
      .lane_cause_s6          (result_s6_q.cause),
      .lane_release_ok_s6     (result_s6_q.release_ok),
      .lane_frees_s6          (result_s6_q.frees),
      .exp_lane_owner_ok_s6   (exp_lane_owner_ok_s6),
      .exp_lane_slot_ok_s6    (exp_lane_slot_ok_s6),
      .exp_lane_account_ok_s6 (exp_lane_account_ok_s6),
      .rate_lane_port_token   (rate_lane_port_token),
      .rate_lane_account_token(rate_lane_account_token),
      .ord_lane_quota_full_s6 (ord_lane_quota_full_s6),
      .ord_lane_free_valid_s6 (ord_lane_free_valid_s6),
      .walk_lane_commit_s6    (walk_lane_commit_s6),
      .smp_lane_cross_s6      (smp_lane_cross_s6),
      .smp_lane_depth_s6      (smp_lane_depth_s6),
      .decide_commit_s6       (decide_commit_s6),
      .decide_reason_s6       (decide_reason_s6),
      .decide_allocate_s6     (decide_allocate_s6),
      .decide_consume_s6      (decide_consume_s6),
      .decide_release_s6      (decide_release_s6),
      .decide_trip_s6         (decide_trip_s6),
      .decide_trip_record_s6  (decide_trip_record_s6)
  );

  pl_rate_limiter u_rate_limiter (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg                    (cfg),
      .lane_rate_consume_s6   (decide_consume_s6),
      .lane_rate_port_s6      (op_q[6].payload.msg.port),
      .lane_rate_account_s6   (op_q[6].payload.msg.account),
      .rate_lane_port_token   (rate_lane_port_token),
      .rate_lane_account_token(rate_lane_account_token)
  );

  assign release_handle_s6 = '{
          generation: result_s6_q.entry_after.generation,
          handle: op_q[6].handle
      };

  // ---------------------------------------------------------------------------
  // S7: commit
  // ---------------------------------------------------------------------------

  logic                          reject_s7_q;
  pl_reason_e                    reason_s7_q;
  logic            [STAMP_W-1:0] stamp_s7_q;
  pl_free_handle_t               allocated_s7_q;
  logic                          allocate_s7_q;
  pl_order_entry_t               before_s7_q;
  pl_order_entry_t               after_s7_q;
  logic                          allocated_s7_flag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_s7_q   <= 1'b0;
      allocate_s7_q <= 1'b0;
    end else begin
      commit_s7_q   <= decide_commit_s6;
      allocate_s7_q <= decide_allocate_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      reject_s7_q         <= op_q[6].source == SRC_MESSAGE && decide_reason_s6 != RSN_NONE;
      reason_s7_q         <= decide_reason_s6;
      stamp_s7_q          <= tod[STAMP_W-1:0];
      allocated_s7_q      <= ord_lane_free_handle_s6;
      before_s7_q         <= result_s6_q.entry_before;
      after_s7_q          <= after_s6;
      allocated_s7_flag_q <= result_s6_q.allocated;
    end
  end

  // Entry written by a committed operation; a new order takes its handle here
  always_comb begin
    entry_handle_s7 = allocate_s7_q ? allocated_s7_q.handle : op_q[7].handle;
    entry_final_s7  = commit_s7_q ? after_s7_q : before_s7_q;
    if (allocate_s7_q) begin
      entry_final_s7.generation = allocated_s7_q.generation;
    end
    entry_write_s7 = valid_q[7] && commit_s7_q && (allocate_s7_q || op_q[7].uses_handle);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_write_s8_q <= 1'b0;
    end else begin
      entry_write_s8_q <= entry_write_s7;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_write_s7) begin
      entry_handle_s8_q <= entry_handle_s7;
      entry_final_s8_q  <= entry_final_s7;
    end
  end

  // Stop the deadline timer of a request or cancel that a drop-copy record answers
  logic                unlink_request_s7;
  logic                unlink_cancel_s7;
  logic                unlink_valid_s8_q;
  logic [HANDLE_W-1:0] unlink_handle_s8_q;
  logic                unlink_cancel_s8_q;

  assign unlink_request_s7 = before_s7_q.request != REQUEST_NONE && !before_s7_q.request_expired &&
      after_s7_q.request == REQUEST_NONE;
  assign unlink_cancel_s7 = before_s7_q.cancel && !before_s7_q.cancel_expired && !after_s7_q.cancel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unlink_valid_s8_q <= 1'b0;
    end else begin
      unlink_valid_s8_q <= valid_q[7] && commit_s7_q && op_q[7].source == SRC_DROPCOPY &&
          (unlink_request_s7 || unlink_cancel_s7);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      unlink_handle_s8_q <= op_q[7].handle;
      unlink_cancel_s8_q <= unlink_cancel_s7;
    end
  end

  assign lane_wheel_unlink_valid = unlink_valid_s8_q;
  assign lane_wheel_unlink_handle = unlink_handle_s8_q;
  assign lane_wheel_unlink_cancel = unlink_cancel_s8_q;

  // The trip leaves in the decision cycle, its cause cycle; it is formed from S6
  // registers only, so no decision logic lies on the path to the kill controller
  assign lane_kill_trip_valid = decide_trip_s6;
  assign lane_kill_trip = decide_trip_record_s6;

  // ---------------------------------------------------------------------------
  // S8: output
  // ---------------------------------------------------------------------------

  pl_lane_output u_output (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .epoch                  (epoch),
      .lane_valid_s7          (valid_q[7]),
      .lane_op_s7             (op_q[7]),
      .lane_commit_s7         (commit_s7_q),
      .lane_reject_s7         (reject_s7_q),
      .lane_reason_s7         (reason_s7_q),
      .lane_stamp_s7          (stamp_s7_q),
      .lane_allocate_s7       (allocate_s7_q),
      .lane_allocated_s7      (allocated_s7_q),
      .lane_entry_s7          (before_s7_q),
      .lane_entry_used_s7     (allocated_s7_flag_q),
      .exp_lane_slot_s7       (exp_lane_slot_s7),
      .lane_symbol_view_s7    (symbol_view_q[7]),
      .smp_lane_view_s7       (smp_lane_view_s7),
      .lane_egr_valid         (lane_egr_valid),
      .lane_egr_entry         (lane_egr_entry),
      .lane_rsp_valid         (lane_rsp_valid),
      .lane_rsp               (lane_rsp),
      .lane_arb_credit_valid  (lane_arb_credit_valid),
      .lane_arb_credit_session(lane_arb_credit_session),
      .lane_reg_rsp_valid     (lane_reg_rsp_valid),
      .lane_reg_rsp           (lane_reg_rsp)
  );

endmodule
