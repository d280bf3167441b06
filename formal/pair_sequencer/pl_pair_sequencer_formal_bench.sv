// Pair sequencer proof harness under random sources

module pl_pair_sequencer_formal_bench
  import pl_pkg::*;
  import pl_lane_pkg::*;
#(
    parameter int unsigned HANDLES  = 8,
    parameter int unsigned PORTS    = 4,
    parameter int unsigned ACCOUNTS = 4,
    parameter int          CYCLES   = 20000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  logic                                           init_done = 1'b0;
  logic          [NUM_ACCOUNTS-1:0]               smp_accounts = '0;
  logic          [            31:0]               scrub_interval = '0;
  logic          [   NUM_LANES-1:0][ QUOTA_W-1:0] fresh_count = '0;
  logic                                           record_valid = 1'b0;
  pl_dc_rec_t                                     record = '0;
  logic                                           token_valid = 1'b0;
  logic          [    HANDLE_W-1:0]               token_handle = '0;
  logic                                           unwind_valid = 1'b0;
  pl_unwind_t                                     unwind = '0;
  logic                                           table_valid = 1'b0;
  pl_table_cmd_t                                  table_command = '0;
  logic                                           walk_valid = 1'b0;
  logic          [    HANDLE_W-1:0]               walk_handle = '0;
  logic          [   NUM_LANES-1:0]               wheel_valid = '0;
  logic          [   NUM_LANES-1:0][HANDLE_W-1:0] wheel_handle = '{1, 0};
  logic          [   NUM_LANES-1:0]               wheel_cancel = '0;
  logic          [NUM_SESSIONS-1:0]               message_valid = '0;
  pl_msg_t       [NUM_SESSIONS-1:0]               message = '0;
  logic                                           unwind_take;
  logic                                           table_take;
  logic                                           walk_take;
  logic          [   NUM_LANES-1:0]               wheel_take;
  logic          [NUM_SESSIONS-1:0]               message_pop;
  logic          [   NUM_LANES-1:0]               lane_valid;
  logic                                           unwind_took = 1'b0;
  logic                                           table_took = 1'b0;
  logic                                           walk_took = 1'b0;
  logic          [   NUM_LANES-1:0]               wheel_took = '0;
  logic          [NUM_SESSIONS-1:0]               message_popped = '0;
  int                                             paired;
  int                                             table_takes;
  int                                             report_takes;
  int                                             scrub_takes;

  pl_pair_sequencer_formal #(
      .HANDLES (HANDLES),
      .PORTS   (PORTS),
      .ACCOUNTS(ACCOUNTS)
  ) u_formal (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done           (init_done),
      .cfg_seq_smp_accounts(smp_accounts),
      .cfg_seq_scrub_interval(scrub_interval),
      .lane_seq_fresh_count(fresh_count),
      .record_valid        (record_valid),
      .record              (record),
      .token_valid         (token_valid),
      .token_handle        (token_handle),
      .unwind_seq_valid    (unwind_valid),
      .unwind_seq_data     (unwind),
      .table_seq_valid     (table_valid),
      .table_seq_command   (table_command),
      .walk_seq_valid      (walk_valid),
      .walk_seq_handle     (walk_handle),
      .wheel_seq_valid     (wheel_valid),
      .wheel_seq_handle    (wheel_handle),
      .wheel_seq_cancel    (wheel_cancel),
      .arb_lane_valid      (message_valid),
      .arb_lane_msg        (message),
      .seq_unwind_take     (unwind_take),
      .seq_table_take      (table_take),
      .seq_walk_take       (walk_take),
      .seq_wheel_take      (wheel_take),
      .lane_arb_pop        (message_pop),
      .seq_lane_valid_s0   (lane_valid)
  );

  function automatic logic [HANDLE_W-1:0] any_handle();
    return HANDLE_W'($urandom_range(HANDLES - 1));
  endfunction

  function automatic pl_msg_t any_message(int session);
    pl_msg_t     msg;
    int unsigned roll;
    msg = pl_msg_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    roll = $urandom_range(2);
    msg.mtype = roll == 0 ? MSG_NEW : roll == 1 ? MSG_REPLACE : MSG_CANCEL;
    msg.port = PORT_W'($urandom_range(PORTS - 1));
    msg.account = ACCOUNT_W'($urandom_range(ACCOUNTS - 1));
    msg.session = SESSION_W'(session);
    msg.token[HANDLE_W-1:0] = any_handle();
    return msg;
  endfunction

  // Drive every source between clock edges, holding what has not been taken
  int unsigned dc_phase = 0;
  int unsigned init_wait = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      init_wait = $urandom_range(10);
    end else begin
      if (init_wait != 0) init_wait--;
      init_done <= init_done || init_wait == 0;
      if ($urandom_range(99) == 0) smp_accounts <= NUM_ACCOUNTS'({$urandom});
      if ($urandom_range(499) == 0) scrub_interval <= 32'($urandom_range(7));
      for (int l = 0; l < NUM_LANES; l++) begin
        if ($urandom_range(49) == 0) fresh_count[l] <= QUOTA_W'($urandom_range(HANDLES));
      end

      // Drop-copy stream: two beats, then the token beat in hand until the last beat
      record_valid <= 1'b0;
      case (dc_phase)
        0: begin
          token_valid <= 1'b0;
          if ($urandom_range(3) == 0) dc_phase = 1;
        end
        1: begin
          token_valid <= 1'b0;
          if ($urandom_range(4) != 0) dc_phase = 2;
        end
        2: begin
          token_valid <= 1'b1;
          token_handle <= any_handle();
          dc_phase = 3;
        end
        3: begin
          if ($urandom_range(2) != 0) begin
            if ($urandom_range(9) == 0) begin
              token_valid <= 1'b0;
              dc_phase = 1;
            end else begin
              record_valid <= 1'b1;
              record <= pl_dc_rec_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
              record.token[HANDLE_W-1:0] <= token_handle;
              dc_phase = 4;
            end
          end
        end
        default: begin
          token_valid <= 1'b0;
          dc_phase = $urandom_range(1);
        end
      endcase

      if (unwind_took || !unwind_valid) begin
        unwind_valid <= $urandom_range(19) == 0;
        unwind <= pl_unwind_t'({$urandom, $urandom});
        unwind.handle <= any_handle();
        unwind.port <= PORT_W'($urandom_range(PORTS - 1));
        unwind.account <= ACCOUNT_W'($urandom_range(ACCOUNTS - 1));
      end
      if (table_took) begin
        table_valid <= 1'b0;
        table_takes++;
      end else if (!table_valid && $urandom_range(9) == 0) begin
        table_valid <= 1'b1;
        table_command <= pl_table_cmd_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                          $urandom, $urandom, $urandom});
        table_command.index <= any_handle();
      end
      if (walk_took || !walk_valid) begin
        walk_valid  <= $urandom_range(7) == 0;
        walk_handle <= any_handle();
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (wheel_took[l]) report_takes++;
        if (wheel_valid[l] && !wheel_took[l] && $urandom_range(49) == 0) begin
          wheel_valid[l] <= 1'b0;
        end else if (wheel_took[l] || !wheel_valid[l]) begin
          wheel_valid[l] <= $urandom_range(4) == 0;
          wheel_handle[l] <= {any_handle() >> 1, 1'(l)};
          wheel_cancel[l] <= 1'($urandom);
        end
      end
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        if (message_popped[s] || !message_valid[s]) begin
          message_valid[s] <= $urandom_range(1) == 0;
          message[s] <= any_message(s);
        end
      end
    end
  end

  // Take what the unit took at the clock edge
  always @(posedge clk) begin
    unwind_took <= rst_n && unwind_take;
    table_took <= rst_n && table_take;
    walk_took <= rst_n && walk_take;
    wheel_took <= rst_n ? wheel_take : '0;
    message_popped <= rst_n ? message_pop : '0;
    if (rst_n && &lane_valid) paired++;
    if (rst_n) scrub_takes += int'(u_formal.g_scrub[0].took) + int'(u_formal.g_scrub[1].took);
  end

  initial begin
    done = 1'b0;
    wait (rst_n);
    repeat (CYCLES) @(posedge clk);
    $display("pl_pair_sequencer_formal_bench: %0d cycles, %0d paired, %0d table commands, %0d reports",
             CYCLES, paired, table_takes, report_takes);
    $display("pl_pair_sequencer_formal_bench: %0d scrub reads", scrub_takes);
    if (paired == 0 || table_takes == 0 || report_takes == 0 || scrub_takes == 0) begin
      $error("pl_pair_sequencer_formal_bench: stimulus reached too little");
    end
    done = 1'b1;
  end

endmodule
