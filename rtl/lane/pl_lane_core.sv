// Check lane core

module pl_lane_core
  import pl_pkg::*;
  import pl_lane_pkg::*;
#(
    parameter  int unsigned LANE          = 0,
    parameter  int unsigned SLOT_DEPTH    = NUM_SLOTS,
    parameter  int unsigned SYMBOL_DEPTH  = NUM_SYMBOLS,
    parameter  int unsigned HANDLE_DEPTH  = NUM_HANDLES,
    localparam int unsigned LANE_HANDLES  = HANDLE_DEPTH / NUM_LANES,
    localparam int unsigned SYMBOL_ADDR_W = (SYMBOL_DEPTH > 1) ? $clog2(SYMBOL_DEPTH) : 1
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic             [        TOD_W-1:0]               tod,
    input  pl_cfg_t                                            cfg,
    input  pl_kill_state_t                                     kill_state,
    output logic                                               core_init_done,
    input  logic                                               seq_lane_valid_s0,
    input  pl_lane_op_t                                        seq_lane_op_s0,
    output logic             [   HANDLE_GAP-2:0]               lane_seq_busy_valid,
    output logic             [   HANDLE_GAP-2:0][HANDLE_W-1:0] lane_seq_busy_handle,
    input  logic                                               feed_sym_write,
    input  logic             [SYMBOL_ADDR_W-1:0]               feed_sym_symbol,
    input  logic             [      PRICE_W-1:0]               feed_sym_price,
    input  logic             [ SYMBOL_DEPTH-1:0]               feed_sym_price_valid,
    input  logic                                               lane_sym_write_s0,
    input  logic             [     SYMBOL_W-1:0]               lane_sym_write_symbol_s0,
    input  logic             [       BAND_W-1:0]               lane_sym_band_s0,
    input  logic                                               lane_sym_restricted_s0,
    output logic             [      QUOTA_W-1:0]               lane_fresh_count,
    output logic                                               lane_shared_valid_s3,
    output pl_exp_op_e                                         lane_shared_op_s3,
    output logic             [    ACCOUNT_W-1:0]               lane_shared_account_s3,
    output logic                                               lane_shared_side_s3,
    output logic             [      PRICE_W-1:0]               lane_shared_held_price_before_s3,
    output logic             [        QTY_W-1:0]               lane_shared_held_qty_before_s3,
    output logic             [      PRICE_W-1:0]               lane_shared_held_price_after_s3,
    output logic             [        QTY_W-1:0]               lane_shared_held_qty_after_s3,
    input  logic                                               shared_lane_account_ok_s6,
    input  logic             [    NUM_PORTS-1:0]               shared_lane_port_token,
    input  logic             [ NUM_ACCOUNTS-1:0]               shared_lane_account_token,
    output logic                                               lane_shared_consume_s6,
    output logic             [       PORT_W-1:0]               lane_shared_port_s6,
    output logic             [    ACCOUNT_W-1:0]               lane_shared_rate_account_s6,
    output logic                                               lane_shared_commit_s7,
    output logic                                               lane_smp_read_s1,
    output logic             [     SYMBOL_W-1:0]               lane_smp_symbol_s2,
    output logic                                               lane_smp_check_s6,
    output pl_smp_update_t                                     lane_smp_update_s6,
    input  logic                                               smp_lane_cross_s6,
    input  logic                                               smp_lane_depth_s6,
    output logic                                               lane_smp_commit_s7,
    output logic                                               lane_smp_view_side_s7,
    output logic                                               lane_smp_view_counts_s7,
    input  logic             [ TABLE_DATA_W-1:0]               smp_lane_view_s7,
    input  logic             [   NUM_SCOPES-1:0]               kill_lane_walked,
    output logic             [ NUM_SESSIONS-1:0]               lane_arb_gate_request,
    input  logic             [ NUM_SESSIONS-1:0]               arb_lane_gate_grant,
    output logic                                               lane_kill_walk_done,
    output logic                                               lane_kill_walk_left,
    output logic                                               lane_kill_walk_sent,
    output logic             [    SESSION_W-1:0]               lane_kill_walk_session,
    output logic                                               lane_egr_valid,
    output pl_egress_entry_t                                   lane_egr_entry,
    output logic                                               lane_rsp_valid,
    output pl_rsp_req_t                                        lane_rsp,
    output logic                                               lane_arb_credit_valid,
    output logic             [    SESSION_W-1:0]               lane_arb_credit_session,
    output logic                                               lane_kill_trip_valid,
    output pl_trip_t                                           lane_kill_trip,
    output logic                                               lane_reg_rsp_valid,
    output pl_table_rsp_t                                      lane_reg_rsp,
    output logic                                               lane_wheel_unlink_valid,
    output logic             [     HANDLE_W-1:0]               lane_wheel_unlink_handle,
    output logic                                               lane_wheel_unlink_cancel,
    input  pl_inject_t                                         lane_inject,
    output logic                                               lane_inject_done,
    input  logic             [ TABLE_DATA_W-1:0]               lane_repair_data,
    output logic                                               lane_mem_event_valid,
    output pl_mem_event_t                                      lane_mem_event,
    output logic                                               lane_mem_scrub_pass
);

  localparam int unsigned STAGES = 8;

  logic [EPOCH_W-1:0] epoch;
  logic               exp_lane_init_done;
  logic               sym_lane_init_done;

  assign epoch = cfg.epoch;
  assign core_init_done = exp_lane_init_done && sym_lane_init_done;

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------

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
    if (s == 1) begin : g_load
      always_ff @(posedge clk) begin
        if (seq_lane_valid_s0) begin
          op_q[s] <= seq_lane_op_s0;
        end
      end
    end else begin : g_shift
      always_ff @(posedge clk) begin
        if (valid_q[s-1]) begin
          op_q[s] <= op_q[s-1];
        end
      end
    end
  end

  // Handles in flight, which a later operation on the same handle must wait for. Nothing
  // waits for a scrub read: an operation close behind one reads the word it read and
  // writes the same correction after it.
  for (genvar s = 1; s < HANDLE_GAP; s++) begin : g_busy
    assign lane_seq_busy_valid[s-1] = valid_q[s] && op_q[s].uses_handle &&
        op_q[s].source != SRC_SCRUB;
    assign lane_seq_busy_handle[s-1] = op_q[s].handle;
  end

  // ---------------------------------------------------------------------------
  // S1: symbol read
  // ---------------------------------------------------------------------------

  logic [SYMBOL_W-1:0] symbol_s1;
  logic [ PRICE_W-1:0] sym_lane_price_s2;
  logic [  BAND_W-1:0] sym_lane_band_s2;
  logic                sym_lane_restricted_s2;
  logic                sym_lane_price_valid_s2;

  // Read the symbol a cycle after select, price and valid bit in the same cycle
  assign symbol_s1 = (op_q[1].source == SRC_TABLE) ?
      op_q[1].payload.table_cmd.command.index[SYMBOL_W-1:0] : op_q[1].payload.msg.symbol;

  pl_symbol_table #(
      .SYMBOL_DEPTH(SYMBOL_DEPTH)
  ) u_symbol_table (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sym_lane_init_done      (sym_lane_init_done),
      .feed_sym_write          (feed_sym_write),
      .feed_sym_symbol         (feed_sym_symbol),
      .feed_sym_price          (feed_sym_price),
      .feed_sym_price_valid    (feed_sym_price_valid),
      .lane_sym_read_s1        (valid_q[1]),
      .lane_sym_symbol_s1      (symbol_s1),
      .lane_sym_write_s0       (lane_sym_write_s0),
      .lane_sym_write_symbol_s0(lane_sym_write_symbol_s0),
      .lane_sym_band_s0        (lane_sym_band_s0),
      .lane_sym_restricted_s0  (lane_sym_restricted_s0),
      .sym_lane_price_s2       (sym_lane_price_s2),
      .sym_lane_band_s2        (sym_lane_band_s2),
      .sym_lane_restricted_s2  (sym_lane_restricted_s2),
      .sym_lane_price_valid_s2 (sym_lane_price_valid_s2)
  );

  // ---------------------------------------------------------------------------
  // Order table
  // ---------------------------------------------------------------------------

  pl_order_entry_t                   ord_lane_entry_s1;
  pl_mem_status_t                    ord_lane_status_s1;
  logic                              entry_write_s7;
  logic            [   HANDLE_W-1:0] entry_handle_s7;
  pl_order_entry_t                   entry_final_s7;
  logic                              entry_write_s8_q;
  logic            [   HANDLE_W-1:0] entry_handle_s8_q;
  pl_order_entry_t                   entry_final_s8_q;
  logic                              ord_lane_free_valid_s6;
  pl_free_handle_t                   ord_lane_free_handle_s6;
  pl_mem_status_t                    ord_lane_free_status_s6;
  logic            [MEM_INDEX_W-1:0] ord_lane_free_index_s6;
  logic            [  NUM_PORTS-1:0] ord_lane_quota_full_s6;
  logic            [    QUOTA_W-1:0] ord_lane_fresh_count;
  logic            [   HANDLE_W-1:0] write_handle_s6;
  pl_mem_status_t                    ord_lane_write_status_s6;
  pl_mem_status_t                    ord_lane_write_status_s7;
  logic                              ord_lane_inject_done;
  logic                              decide_allocate_s6;
  logic                              decide_drop_s6;
  logic                              decide_release_s6;
  pl_free_handle_t                   release_handle_s6;
  logic            [     PORT_W-1:0] release_port_s6;

  // Address the operation in S6 will write, for the injection compare
  assign write_handle_s6 = (op_q[6].source == SRC_MESSAGE && op_q[6].payload.msg.mtype == MSG_NEW) ?
      ord_lane_free_handle_s6.handle : op_q[6].handle;

  pl_order_table #(
      .LANE        (LANE),
      .HANDLE_DEPTH(LANE_HANDLES)
  ) u_order_table (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cfg                       (cfg),
      .lane_ord_read_s0          (seq_lane_valid_s0),
      .lane_ord_handle_s0        (seq_lane_op_s0.handle),
      .ord_lane_entry_s1         (ord_lane_entry_s1),
      .ord_lane_status_s1        (ord_lane_status_s1),
      .lane_ord_write_s7         (entry_write_s7),
      .lane_ord_handle_s7        (entry_handle_s7),
      .lane_ord_entry_s7         (entry_final_s7),
      .lane_ord_inject           (lane_inject),
      .lane_ord_write_handle_s6  (write_handle_s6),
      .ord_lane_write_status_s6  (ord_lane_write_status_s6),
      .ord_lane_write_status_s7  (ord_lane_write_status_s7),
      .ord_lane_inject_done      (ord_lane_inject_done),
      .ord_lane_free_valid_s6    (ord_lane_free_valid_s6),
      .ord_lane_free_handle_s6   (ord_lane_free_handle_s6),
      .ord_lane_free_status_s6   (ord_lane_free_status_s6),
      .ord_lane_free_index_s6    (ord_lane_free_index_s6),
      .lane_ord_allocate_s6      (decide_allocate_s6),
      .lane_ord_drop_s6          (decide_drop_s6),
      .lane_ord_allocate_port_s6 (op_q[6].payload.msg.port),
      .lane_ord_release_s6       (decide_release_s6),
      .lane_ord_release_handle_s6(release_handle_s6),
      .lane_ord_release_port_s6  (release_port_s6),
      .ord_lane_quota_full_s6    (ord_lane_quota_full_s6),
      .ord_lane_fresh_count      (ord_lane_fresh_count)
  );

  assign lane_fresh_count = ord_lane_fresh_count;

  // ---------------------------------------------------------------------------
  // S1: newest entry, ladder read
  // ---------------------------------------------------------------------------

  pl_order_entry_t entry_s1;
  pl_order_entry_t entry_s2_q;
  logic            s1_hit_s7;
  logic            s1_hit_s8;
  pl_mem_status_t  status_s1;
  pl_mem_status_t  status_s2_q;
  pl_mem_status_t  write_status_s8_q;

  // Take entries written in the read cycle (S8) or being written now (S7)
  assign s1_hit_s7 = entry_write_s7 && entry_handle_s7 == op_q[1].handle;
  assign s1_hit_s8 = entry_write_s8_q && entry_handle_s8_q == op_q[1].handle;
  assign entry_s1 = s1_hit_s7 ? entry_final_s7 : s1_hit_s8 ? entry_final_s8_q : ord_lane_entry_s1;

  // A written copy carries the errors that injection planted in its word
  assign status_s1 = s1_hit_s7 ? ord_lane_write_status_s7 : s1_hit_s8 ? write_status_s8_q :
      ord_lane_status_s1;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      entry_s2_q  <= entry_s1;
      status_s2_q <= status_s1;
    end
  end

  pl_msg_t msg_s1;
  logic    order_s1;

  assign msg_s1 = op_q[1].payload.msg;
  assign order_s1 = op_q[1].source == SRC_MESSAGE &&
      (msg_s1.mtype == MSG_NEW || msg_s1.mtype == MSG_REPLACE);

  // Take a ladder bank only for operations that can check or change the ladders
  always_comb begin
    case (op_q[1].source)
      SRC_MESSAGE: lane_smp_read_s1 = order_s1 && op_q[1].participate;
      SRC_UNWIND: begin
        lane_smp_read_s1 = op_q[1].payload.unwind.unwind.mtype == MSG_NEW ||
            op_q[1].payload.unwind.unwind.mtype == MSG_REPLACE;
      end
      SRC_DROPCOPY, SRC_TABLE: lane_smp_read_s1 = 1'b1;
      default: lane_smp_read_s1 = 1'b0;
    endcase
    lane_smp_read_s1 &= valid_q[1];
  end

  // ---------------------------------------------------------------------------
  // S2: ladder symbol, static checks and symbol readback
  // ---------------------------------------------------------------------------

  logic       [63:0] symbol_view_s2;
  logic       [63:0] symbol_view_q         [3:STAGES-1];
  logic              s2_is_order;
  pl_reason_e        static_lane_reason_s6;

  assign s2_is_order = op_q[2].source == SRC_MESSAGE &&
      (op_q[2].payload.msg.mtype == MSG_NEW || op_q[2].payload.msg.mtype == MSG_REPLACE);

  pl_table_cmd_t command_s2;

  assign command_s2 = op_q[2].payload.table_cmd.command;

  // Send the message's symbol for an order, the index for a ladder read, else the entry's.
  // The entry is the one registered in S1, not the S2 exact one, which would put the S6
  // and S7 forwarding in front of this output.
  always_comb begin
    lane_smp_symbol_s2 = entry_s2_q.symbol;
    if (s2_is_order) begin
      lane_smp_symbol_s2 = op_q[2].payload.msg.symbol;
    end else if (op_q[2].source == SRC_TABLE && command_s2.table_id == TABLE_SMP) begin
      lane_smp_symbol_s2 = command_s2.index[SYMBOL_W-1:0];
    end
  end

  pl_static_check u_static_check (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cfg                      (cfg),
      .lane_static_valid_s1     (valid_q[1]),
      .lane_static_price_s1     (op_q[1].payload.msg.price),
      .lane_static_qty_s1       (op_q[1].payload.msg.quantity),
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
  // S2: entry exact, walk reads
  // ---------------------------------------------------------------------------

  pl_order_entry_t entry_s2;
  pl_order_entry_t final_s6;
  logic            s2_hit_s6;
  logic            s2_hit_s7;
  logic            current_s2;
  logic            allocated_s3_q;
  pl_mem_status_t  status_s2;
  pl_mem_status_t  record_status_s6;
  pl_mem_status_t  mem_lane_status_s6;
  logic            commit_record_write_s6;
  logic            unreadable_s2;

  // The operation five ahead has decided, and a record four ahead is settled
  assign s2_hit_s7 = entry_write_s7 && entry_handle_s7 == op_q[2].handle;
  assign s2_hit_s6 = valid_q[6] && op_q[6].source == SRC_DROPCOPY &&
      op_q[6].handle == op_q[2].handle;
  assign entry_s2 = s2_hit_s7 ? entry_final_s7 : s2_hit_s6 ? final_s6 : entry_s2_q;

  // A record that writes passes on its written word, one that does not the word it read
  assign record_status_s6 = commit_record_write_s6 ? ord_lane_write_status_s6 : mem_lane_status_s6;
  assign status_s2 = s2_hit_s7 ? ord_lane_write_status_s7 : s2_hit_s6 ? record_status_s6 :
      status_s2_q;
  assign unreadable_s2 = op_q[2].uses_handle && status_s2.uncorrectable;

  // A handle is current only in its own lane and below that lane's never-used count
  assign current_s2 = lane_of(
      op_q[2].handle
  ) == 1'(LANE) && 32'(op_q[2].handle >> 1) < LANE_HANDLES &&
      QUOTA_W'(op_q[2].handle >> 1) < ord_lane_fresh_count;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      allocated_s3_q <= current_s2;
    end
  end

  logic walk_lane_commit_s6;

  pl_lane_walk u_walk (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .kill_lane_walked      (kill_lane_walked),
      .lane_walk_valid_s2    (valid_q[2] && op_q[2].source == SRC_WALK),
      .lane_walk_current_s2  (current_s2 && !unreadable_s2),
      .lane_walk_entry_s2    (entry_s2),
      .lane_arb_gate_request (lane_arb_gate_request),
      .arb_lane_gate_grant   (arb_lane_gate_grant),
      .walk_lane_commit_s6   (walk_lane_commit_s6),
      .lane_kill_walk_done   (lane_kill_walk_done),
      .lane_kill_walk_left   (lane_kill_walk_left),
      .lane_kill_walk_sent   (lane_kill_walk_sent),
      .lane_kill_walk_session(lane_kill_walk_session)
  );

  // ---------------------------------------------------------------------------
  // S2 to S4: order match
  // ---------------------------------------------------------------------------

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
      .LANE        (LANE),
      .HANDLE_DEPTH(LANE_HANDLES)
  ) u_order_match (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .epoch                         (epoch),
      .ord_match_fresh_count         (ord_lane_fresh_count),
      .lane_match_valid_s2           (valid_q[2]),
      .lane_match_op_s2              (op_q[2]),
      .lane_match_entry_s2           (entry_s2),
      .lane_match_unreadable_s2      (unreadable_s2),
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
  // S3: exposure request, slot half here and account half shared
  // ---------------------------------------------------------------------------

  logic                           exp_lane_owner_ok_s6;
  logic                           exp_lane_slot_ok_s6;
  logic                           exp_lane_corrected_s6;
  logic                           exp_lane_uncorrectable_s6;
  logic          [SYNDROME_W-1:0] exp_lane_syndrome_s6;
  logic                           exp_lane_inject_done;
  logic                           commit_s7_q;
  pl_slot_view_t                  exp_lane_slot_s7;
  pl_table_cmd_t                  command_s3;
  logic                           known_s4_q;
  logic                           allocated_s4_q;

  assign command_s3 = op_q[3].payload.table_cmd.command;

  pl_exposure #(
      .LANE      (LANE),
      .SLOT_DEPTH(SLOT_DEPTH)
  ) u_exposure (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .exp_lane_init_done         (exp_lane_init_done),
      .lane_exp_valid_s3          (match_exp_valid_s3),
      .lane_exp_op_s3             (match_exp_op_s3),
      .lane_exp_slot_s3           (match_exp_slot_s3),
      .lane_exp_account_s3        (match_exp_account_s3),
      .lane_exp_side_s3           (match_exp_side_s3),
      .lane_exp_symbol_s3         (match_exp_symbol_s3),
      .lane_exp_held_qty_before_s3(match_exp_qty_before_s3),
      .lane_exp_held_qty_after_s3 (match_exp_qty_after_s3),
      .lane_exp_fill_s3           (match_exp_fill_s3),
      .lane_exp_long_limit_s3     (command_s3.long_limit),
      .lane_exp_short_limit_s3    (command_s3.short_limit),
      .lane_exp_position_s3       (command_s3.position),
      .lane_exp_repair_s3         (op_q[3].source == SRC_TABLE && command_s3.repair),
      .lane_exp_open_buy_s3       (lane_repair_data[127:96]),
      .lane_exp_open_sell_s3      (lane_repair_data[159:128]),
      .exp_lane_owner_ok_s6       (exp_lane_owner_ok_s6),
      .exp_lane_slot_ok_s6        (exp_lane_slot_ok_s6),
      .exp_lane_corrected_s6      (exp_lane_corrected_s6),
      .exp_lane_uncorrectable_s6  (exp_lane_uncorrectable_s6),
      .exp_lane_syndrome_s6       (exp_lane_syndrome_s6),
      .lane_exp_inject            (lane_inject),
      .exp_lane_inject_done       (exp_lane_inject_done),
      .lane_exp_commit_s7         (commit_s7_q),
      .exp_lane_slot_s7           (exp_lane_slot_s7)
  );

  assign lane_inject_done = ord_lane_inject_done || exp_lane_inject_done;

  assign lane_shared_valid_s3 = match_exp_valid_s3;
  assign lane_shared_op_s3 = match_exp_op_s3;
  assign lane_shared_account_s3 = match_exp_account_s3;
  assign lane_shared_side_s3 = match_exp_side_s3;
  assign lane_shared_held_price_before_s3 = match_exp_price_before_s3;
  assign lane_shared_held_qty_before_s3 = match_exp_qty_before_s3;
  assign lane_shared_held_price_after_s3 = match_exp_price_after_s3;
  assign lane_shared_held_qty_after_s3 = match_exp_qty_after_s3;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      known_s4_q     <= match_lane_known_s3;
      allocated_s4_q <= allocated_s3_q;
    end
  end

  // ---------------------------------------------------------------------------
  // S2 to S7: memory status and events
  // ---------------------------------------------------------------------------

  logic mem_lane_entry_bad_s6;
  logic mem_lane_entry_fixed_s6;
  logic allocate_s7;

  pl_lane_memory #(
      .LANE        (LANE),
      .HANDLE_DEPTH(LANE_HANDLES)
  ) u_memory (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .epoch                   (epoch),
      .ord_mem_fresh_count     (ord_lane_fresh_count),
      .lane_mem_valid_s2       (valid_q[2]),
      .lane_mem_op_s2          (op_q[2]),
      .lane_mem_status_s2      (status_s2),
      .ord_mem_free_handle_s6  (ord_lane_free_handle_s6.handle),
      .lane_mem_allocate_s7    (allocate_s7),
      .match_mem_exp_valid_s3  (match_exp_valid_s3),
      .match_mem_slot_s3       (match_exp_slot_s3),
      .exp_mem_corrected_s6    (exp_lane_corrected_s6),
      .exp_mem_uncorrectable_s6(exp_lane_uncorrectable_s6),
      .exp_mem_syndrome_s6     (exp_lane_syndrome_s6),
      .ord_mem_free_status_s6  (ord_lane_free_status_s6),
      .ord_mem_free_index_s6   (ord_lane_free_index_s6),
      .lane_mem_allocate_s6    (decide_allocate_s6),
      .lane_mem_drop_s6        (decide_drop_s6),
      .mem_lane_status_s6      (mem_lane_status_s6),
      .mem_lane_entry_bad_s6   (mem_lane_entry_bad_s6),
      .mem_lane_entry_fixed_s6 (mem_lane_entry_fixed_s6),
      .lane_mem_event_valid    (lane_mem_event_valid),
      .lane_mem_event          (lane_mem_event),
      .lane_mem_scrub_pass     (lane_mem_scrub_pass)
  );

  // ---------------------------------------------------------------------------
  // S4 to S8: decision, commit and output
  // ---------------------------------------------------------------------------

  pl_lane_commit u_commit (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .tod                           (tod),
      .cfg                           (cfg),
      .kill_state                    (kill_state),
      .epoch                         (epoch),
      .lane_valid_s4                 (valid_q[4]),
      .lane_valid_s5                 (valid_q[5]),
      .lane_valid_s6                 (valid_q[6]),
      .lane_op_s6                    (op_q[6]),
      .lane_valid_s7                 (valid_q[7]),
      .lane_op_s7                    (op_q[7]),
      .lane_known_s4                 (known_s4_q),
      .lane_allocated_s4             (allocated_s4_q),
      .match_lane_reason_s4          (match_lane_reason_s4),
      .match_lane_cause_s4           (match_lane_cause_s4),
      .match_lane_release_ok_s4      (match_lane_release_ok_s4),
      .match_lane_frees_s4           (match_lane_frees_s4),
      .match_lane_before_s4          (match_lane_before_s4),
      .match_lane_after_s4           (match_lane_after_s4),
      .match_lane_final_s4           (match_lane_final_s4),
      .match_lane_remove_price_s4    (match_lane_remove_price_s4),
      .match_lane_remove_new_price_s4(match_lane_remove_new_price_s4),
      .match_lane_same_price_s4      (match_lane_same_price_s4),
      .static_lane_reason_s6         (static_lane_reason_s6),
      .mem_lane_entry_bad_s6         (mem_lane_entry_bad_s6),
      .mem_lane_entry_fixed_s6       (mem_lane_entry_fixed_s6),
      .exp_lane_slot_bad_s6          (exp_lane_uncorrectable_s6),
      .exp_lane_owner_ok_s6          (exp_lane_owner_ok_s6),
      .exp_lane_slot_ok_s6           (exp_lane_slot_ok_s6),
      .shared_lane_account_ok_s6     (shared_lane_account_ok_s6),
      .shared_lane_port_token        (shared_lane_port_token),
      .shared_lane_account_token     (shared_lane_account_token),
      .ord_lane_quota_full_s6        (ord_lane_quota_full_s6),
      .ord_lane_free_valid_s6        (ord_lane_free_valid_s6),
      .ord_lane_free_handle_s6       (ord_lane_free_handle_s6),
      .ord_lane_free_bad_s6          (ord_lane_free_status_s6.uncorrectable),
      .walk_lane_commit_s6           (walk_lane_commit_s6),
      .smp_lane_cross_s6             (smp_lane_cross_s6),
      .smp_lane_depth_s6             (smp_lane_depth_s6),
      .exp_lane_slot_s7              (exp_lane_slot_s7),
      .lane_symbol_view_s7           (symbol_view_q[7]),
      .smp_lane_view_s7              (smp_lane_view_s7),
      .lane_repair_data              (lane_repair_data),
      .commit_final_s6               (final_s6),
      .commit_record_write_s6        (commit_record_write_s6),
      .commit_allocate_s6            (decide_allocate_s6),
      .commit_drop_s6                (decide_drop_s6),
      .commit_allocate_s7            (allocate_s7),
      .commit_consume_s6             (lane_shared_consume_s6),
      .commit_release_s6             (decide_release_s6),
      .commit_release_handle_s6      (release_handle_s6),
      .commit_release_port_s6        (release_port_s6),
      .lane_smp_check_s6             (lane_smp_check_s6),
      .lane_smp_update_s6            (lane_smp_update_s6),
      .commit_s7_q                   (commit_s7_q),
      .entry_write_s7                (entry_write_s7),
      .entry_handle_s7               (entry_handle_s7),
      .entry_final_s7                (entry_final_s7),
      .lane_egr_valid                (lane_egr_valid),
      .lane_egr_entry                (lane_egr_entry),
      .lane_rsp_valid                (lane_rsp_valid),
      .lane_rsp                      (lane_rsp),
      .lane_arb_credit_valid         (lane_arb_credit_valid),
      .lane_arb_credit_session       (lane_arb_credit_session),
      .lane_kill_trip_valid          (lane_kill_trip_valid),
      .lane_kill_trip                (lane_kill_trip),
      .lane_reg_rsp_valid            (lane_reg_rsp_valid),
      .lane_reg_rsp                  (lane_reg_rsp),
      .lane_wheel_unlink_valid       (lane_wheel_unlink_valid),
      .lane_wheel_unlink_handle      (lane_wheel_unlink_handle),
      .lane_wheel_unlink_cancel      (lane_wheel_unlink_cancel)
  );

  assign lane_shared_port_s6 = op_q[6].payload.msg.port;
  assign lane_shared_rate_account_s6 = op_q[6].payload.msg.account;
  assign lane_shared_commit_s7 = commit_s7_q;
  assign lane_smp_commit_s7 = commit_s7_q;
  assign lane_smp_view_side_s7 = op_q[7].payload.table_cmd.command.index[SMP_INDEX_SIDE_BIT];
  assign lane_smp_view_counts_s7 = op_q[7].payload.table_cmd.command.index[SMP_INDEX_COUNTS_BIT];

  // Hold the last entry write for reads in the cycle it lands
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
      write_status_s8_q <= ord_lane_write_status_s7;
    end
  end

endmodule
