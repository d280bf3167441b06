// Register file

module pl_regfile
  import pl_pkg::*;
  import pl_control_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  init_done,
    input  logic                                                  desk_awvalid,
    output logic                                                  desk_awready,
    input  logic          [      AXIL_ADDR_W-1:0]                 desk_awaddr,
    input  logic          [                  2:0]                 desk_awprot,
    input  logic                                                  desk_wvalid,
    output logic                                                  desk_wready,
    input  logic          [      AXIL_DATA_W-1:0]                 desk_wdata,
    input  logic          [    AXIL_DATA_W/8-1:0]                 desk_wstrb,
    output logic                                                  desk_bvalid,
    input  logic                                                  desk_bready,
    output logic          [                  1:0]                 desk_bresp,
    input  logic                                                  desk_arvalid,
    output logic                                                  desk_arready,
    input  logic          [      AXIL_ADDR_W-1:0]                 desk_araddr,
    input  logic          [                  2:0]                 desk_arprot,
    output logic                                                  desk_rvalid,
    input  logic                                                  desk_rready,
    output logic          [      AXIL_DATA_W-1:0]                 desk_rdata,
    output logic          [                  1:0]                 desk_rresp,
    input  logic                                                  safety_awvalid,
    output logic                                                  safety_awready,
    input  logic          [      AXIL_ADDR_W-1:0]                 safety_awaddr,
    input  logic          [                  2:0]                 safety_awprot,
    input  logic                                                  safety_wvalid,
    output logic                                                  safety_wready,
    input  logic          [      AXIL_DATA_W-1:0]                 safety_wdata,
    input  logic          [    AXIL_DATA_W/8-1:0]                 safety_wstrb,
    output logic                                                  safety_bvalid,
    input  logic                                                  safety_bready,
    output logic          [                  1:0]                 safety_bresp,
    input  logic                                                  safety_arvalid,
    output logic                                                  safety_arready,
    input  logic          [      AXIL_ADDR_W-1:0]                 safety_araddr,
    input  logic          [                  2:0]                 safety_arprot,
    output logic                                                  safety_rvalid,
    input  logic                                                  safety_rready,
    output logic          [      AXIL_DATA_W-1:0]                 safety_rdata,
    output logic          [                  1:0]                 safety_rresp,
    output pl_cfg_t                                               cfg,
    output logic          [NUM_CONTROL_PORTS-1:0]                 reg_kill_trip_valid,
    output logic          [NUM_CONTROL_PORTS-1:0][   SCOPE_W-1:0] reg_kill_trip_scope,
    output logic          [NUM_CONTROL_PORTS-1:0]                 reg_kill_key_valid,
    output logic          [NUM_CONTROL_PORTS-1:0][          31:0] reg_kill_key,
    output logic                                                  reg_kill_arm_valid,
    output logic          [          SCOPE_W-1:0]                 reg_kill_arm_scope,
    input  logic          [       NUM_SCOPES-1:0][           1:0] kill_reg_scope_state,
    input  logic          [          NONCE_W-1:0]                 kill_reg_nonce,
    output logic                                                  reg_kill_ring_read,
    output logic          [                  7:0]                 reg_kill_ring_select,
    input  pl_event_t                                             kill_reg_ring_record,
    input  logic          [                 31:0]                 kill_reg_ring_count,
    input  logic          [                 31:0]                 kill_reg_ring_lost,
    input  logic                                                  kill_reg_ring_overflow,
    input  logic                                                  kill_reg_walk_active,
    output logic                                                  reg_lane_req_valid,
    output pl_table_req_t                                         reg_lane_req,
    input  logic                                                  lane_reg_req_ready,
    input  logic                                                  lane_reg_rsp_valid,
    input  pl_table_rsp_t                                         lane_reg_rsp,
    input  logic          [     NUM_ACCOUNTS-1:0][NOTIONAL_W-1:0] lane_reg_open_buy,
    input  logic          [     NUM_ACCOUNTS-1:0][NOTIONAL_W-1:0] lane_reg_open_sell,
    output pl_inject_t                                            reg_lane_inject,
    input  logic          [        NUM_LANES-1:0]                 lane_reg_inject_done,
    input  logic          [        NUM_LANES-1:0]                 lane_mem_event_valid,
    input  pl_mem_event_t [        NUM_LANES-1:0]                 lane_mem_event,
    input  logic          [        NUM_LANES-1:0]                 lane_mem_scrub_pass,
    output logic                                                  mem_kill_trip_valid,
    output pl_trip_t                                              mem_kill_trip,
    output logic                                                  mem_kill_held,
    output logic          [      AXIL_ADDR_W-1:0]                 reg_stats_addr,
    input  logic          [      AXIL_DATA_W-1:0]                 stats_reg_rdata,
    output logic          [NUM_CONTROL_PORTS-1:0]                 reg_wdog_heartbeat,
    output logic          [    NUM_WATCHDOGS-1:0]                 reg_wdog_timeout_write
);

  localparam int unsigned STRB_W = AXIL_DATA_W / 8;
  localparam int unsigned KEY_SCOPE_LSB = 24;
  localparam int unsigned KEY_SCOPE_W = 8;
  localparam int unsigned RING_SELECT_W = 8;
  localparam int unsigned WORD_W = AXIL_DATA_W;

  // Port-side requests
  logic [NUM_CONTROL_PORTS-1:0] write_valid;
  logic [NUM_CONTROL_PORTS-1:0][AXIL_ADDR_W-1:0] write_addr;
  logic [NUM_CONTROL_PORTS-1:0][AXIL_DATA_W-1:0] write_data;
  logic [NUM_CONTROL_PORTS-1:0][STRB_W-1:0] write_strb;
  logic [NUM_CONTROL_PORTS-1:0] write_error;
  logic [NUM_CONTROL_PORTS-1:0] write_apply;
  pl_reg_decode_t [NUM_CONTROL_PORTS-1:0] write_decode;
  logic [NUM_CONTROL_PORTS-1:0] read_request;
  logic [NUM_CONTROL_PORTS-1:0][AXIL_ADDR_W-1:0] read_addr;
  logic [NUM_CONTROL_PORTS-1:0] read_issue;
  logic [NUM_CONTROL_PORTS-1:0] read_done;
  logic [NUM_CONTROL_PORTS-1:0][AXIL_ADDR_W-1:0] error_addr;

  // Table access
  logic [NUM_CONTROL_PORTS-1:0] table_busy;
  logic [NUM_CONTROL_PORTS-1:0][AXIL_DATA_W-1:0] table_cmd_word;
  logic [NUM_CONTROL_PORTS-1:0][HANDLE_W-1:0] table_index;
  logic [NUM_CONTROL_PORTS-1:0][TABLE_DATA_W-1:0] table_data;

  // Shared read pipeline
  logic issue_port_r1;
  logic issue_valid_r1;
  pl_reg_decode_t issue_decode_r1;
  logic [AXIL_DATA_W-1:0] local_data_r1;
  logic local_error_r1;
  logic local_stats_r1;
  logic local_ring_r1;
  logic valid_r2_q;
  logic port_r2_q;
  logic [AXIL_DATA_W-1:0] data_r2_q;
  logic error_r2_q;
  logic stats_r2_q;
  logic ring_r2_q;
  logic [1:0] ring_word_r2_q;
  logic [$bits(pl_event_t)-1:0] ring_bits_r2;
  logic [AXIL_DATA_W-1:0] read_data_r2;

  logic [NUM_CONTROL_PORTS-1:0][RING_SELECT_W-1:0] ring_select_q;
  logic [NUM_CONTROL_PORTS-1:0][WORD_W-1:0] open_buy_high_q;
  logic [NUM_CONTROL_PORTS-1:0][WORD_W-1:0] open_sell_high_q;
  logic [NUM_ACCOUNTS-1:0][WORD_W-1:0] open_buy_low;
  logic [NUM_ACCOUNTS-1:0][WORD_W-1:0] open_sell_low;
  logic capture_buy_r1;
  logic capture_sell_r1;
  pl_cfg_t cfg_q;
  logic epoch_written;

  // Memory protection registers
  logic [AXIL_DATA_W-1:0] mem_error_word;
  logic [AXIL_DATA_W-1:0] inject_index_word;
  logic [AXIL_DATA_W-1:0] inject_bits_word;
  pl_mem_counts_t [NUM_LANES-1:0] mem_count;
  logic [NUM_LANES-1:0][AXIL_DATA_W-1:0] scrub_passes;

  // Connect the desk port
  pl_axil_slave u_desk (
      .clk         (clk),
      .rst_n       (rst_n),
      .awvalid     (desk_awvalid),
      .awready     (desk_awready),
      .awaddr      (desk_awaddr),
      .awprot      (desk_awprot),
      .wvalid      (desk_wvalid),
      .wready      (desk_wready),
      .wdata       (desk_wdata),
      .wstrb       (desk_wstrb),
      .bvalid      (desk_bvalid),
      .bready      (desk_bready),
      .bresp       (desk_bresp),
      .arvalid     (desk_arvalid),
      .arready     (desk_arready),
      .araddr      (desk_araddr),
      .arprot      (desk_arprot),
      .rvalid      (desk_rvalid),
      .rready      (desk_rready),
      .rdata       (desk_rdata),
      .rresp       (desk_rresp),
      .write_valid (write_valid[CONTROL_DESK]),
      .write_addr  (write_addr[CONTROL_DESK]),
      .write_data  (write_data[CONTROL_DESK]),
      .write_strb  (write_strb[CONTROL_DESK]),
      .write_error (write_error[CONTROL_DESK]),
      .read_request(read_request[CONTROL_DESK]),
      .read_addr   (read_addr[CONTROL_DESK]),
      .read_issue  (read_issue[CONTROL_DESK]),
      .read_done   (read_done[CONTROL_DESK]),
      .read_data   (read_data_r2),
      .read_error  (error_r2_q),
      .error_addr  (error_addr[CONTROL_DESK])
  );

  // Connect the safety port
  pl_axil_slave u_safety (
      .clk         (clk),
      .rst_n       (rst_n),
      .awvalid     (safety_awvalid),
      .awready     (safety_awready),
      .awaddr      (safety_awaddr),
      .awprot      (safety_awprot),
      .wvalid      (safety_wvalid),
      .wready      (safety_wready),
      .wdata       (safety_wdata),
      .wstrb       (safety_wstrb),
      .bvalid      (safety_bvalid),
      .bready      (safety_bready),
      .bresp       (safety_bresp),
      .arvalid     (safety_arvalid),
      .arready     (safety_arready),
      .araddr      (safety_araddr),
      .arprot      (safety_arprot),
      .rvalid      (safety_rvalid),
      .rready      (safety_rready),
      .rdata       (safety_rdata),
      .rresp       (safety_rresp),
      .write_valid (write_valid[CONTROL_SAFETY]),
      .write_addr  (write_addr[CONTROL_SAFETY]),
      .write_data  (write_data[CONTROL_SAFETY]),
      .write_strb  (write_strb[CONTROL_SAFETY]),
      .write_error (write_error[CONTROL_SAFETY]),
      .read_request(read_request[CONTROL_SAFETY]),
      .read_addr   (read_addr[CONTROL_SAFETY]),
      .read_issue  (read_issue[CONTROL_SAFETY]),
      .read_done   (read_done[CONTROL_SAFETY]),
      .read_data   (read_data_r2),
      .read_error  (error_r2_q),
      .error_addr  (error_addr[CONTROL_SAFETY])
  );

  // Check each write against the map and the port's rights
  for (genvar p = 0; p < NUM_CONTROL_PORTS; p++) begin : g_write
    pl_reg_select_e select;
    logic [AXIL_DATA_W-1:0] data;
    logic writable;
    logic desk_only;
    logic rights_error;
    logic value_error;
    logic epoch_error;
    logic table_locked;

    assign write_decode[p] = pl_reg_decode(write_addr[p]);
    assign select = write_decode[p].select;
    assign data = write_data[p];

    // Take only whole-word writes
    assign writable = pl_reg_writable(write_decode[p]);
    assign desk_only = pl_reg_desk_only(select);
    assign rights_error = !writable || (p == CONTROL_SAFETY && desk_only) || write_strb[p] != '1;

    // Refuse scopes past the last one
    assign value_error = ((select == SEL_TRIP || select == SEL_ARM)
        && data[7:0] >= 8'(NUM_SCOPES))
        || (select == SEL_RESET_KEY && data[KEY_SCOPE_LSB+:KEY_SCOPE_W] >= 8'(NUM_SCOPES));

    // Write the epoch once, and keep every session inhibited until it is written
    assign epoch_error = (select == SEL_EPOCH && epoch_written)
        || (select == SEL_SESSION_MODE && !epoch_written && !data[1]);

    // Lock the table registers while a command is out
    assign table_locked = table_busy[p]
        && (select == SEL_TABLE_CMD || select == SEL_TABLE_INDEX || select == SEL_TABLE_DATA);

    assign write_error[p] = rights_error || value_error || epoch_error || table_locked;
    assign write_apply[p] = write_valid[p] && !write_error[p];

    // Send kill controller and watchdog requests
    assign reg_kill_trip_valid[p] = write_apply[p] && select == SEL_TRIP;
    assign reg_kill_trip_scope[p] = data[SCOPE_W-1:0];
    assign reg_kill_key_valid[p] = write_apply[p] && select == SEL_RESET_KEY;
    assign reg_kill_key[p] = data;
    assign reg_wdog_heartbeat[p] = write_apply[p] && select == SEL_HEARTBEAT;
  end

  assign reg_kill_arm_valid = write_apply[CONTROL_DESK]
      && write_decode[CONTROL_DESK].select == SEL_ARM;
  assign reg_kill_arm_scope = write_data[CONTROL_DESK][SCOPE_W-1:0];

  // Keep one ring select per port
  for (genvar p = 0; p < NUM_CONTROL_PORTS; p++) begin : g_ring_select
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_select_q[p] <= '0;
      end else if (write_apply[p] && write_decode[p].select == SEL_RING_SELECT) begin
        ring_select_q[p] <= write_data[p][RING_SELECT_W-1:0];
      end
    end
  end

  // Restart a watchdog count on a write of its timeout
  for (genvar i = 0; i < NUM_WATCHDOGS; i++) begin : g_timeout_write
    assign reg_wdog_timeout_write[i] = write_apply[CONTROL_DESK]
        && write_decode[CONTROL_DESK].select == SEL_WATCHDOG
        && write_decode[CONTROL_DESK].index == 5'(i);
  end

  // Store the configuration from desk writes
  pl_reg_config u_config (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_apply  (write_apply[CONTROL_DESK]),
      .write_decode (write_decode[CONTROL_DESK]),
      .write_data   (write_data[CONTROL_DESK]),
      .cfg          (cfg_q),
      .epoch_written(epoch_written)
  );

  assign cfg = cfg_q;

  // Run indirect table commands
  pl_reg_table u_table (
      .clk               (clk),
      .rst_n             (rst_n),
      .write_apply       (write_apply),
      .write_decode      (write_decode),
      .write_data        (write_data),
      .table_busy        (table_busy),
      .table_cmd_word    (table_cmd_word),
      .table_index       (table_index),
      .table_data        (table_data),
      .reg_lane_req_valid(reg_lane_req_valid),
      .reg_lane_req      (reg_lane_req),
      .lane_reg_req_ready(lane_reg_req_ready),
      .lane_reg_rsp_valid(lane_reg_rsp_valid),
      .lane_reg_rsp      (lane_reg_rsp)
  );

  // Hold the memory error record, counters and injection register
  pl_mem_status u_mem_status (
      .clk                 (clk),
      .rst_n               (rst_n),
      .write_apply         (write_apply[CONTROL_DESK]),
      .write_decode        (write_decode[CONTROL_DESK]),
      .write_data          (write_data[CONTROL_DESK]),
      .reg_lane_inject     (reg_lane_inject),
      .lane_reg_inject_done(lane_reg_inject_done),
      .lane_mem_event_valid(lane_mem_event_valid),
      .lane_mem_event      (lane_mem_event),
      .lane_mem_scrub_pass (lane_mem_scrub_pass),
      .mem_kill_trip_valid (mem_kill_trip_valid),
      .mem_kill_trip       (mem_kill_trip),
      .mem_kill_held       (mem_kill_held),
      .mem_error_word      (mem_error_word),
      .inject_index_word   (inject_index_word),
      .inject_bits_word    (inject_bits_word),
      .mem_count           (mem_count),
      .scrub_passes        (scrub_passes)
  );

  // Issue one read per cycle, desk first
  assign read_issue[CONTROL_DESK] = read_request[CONTROL_DESK];
  assign read_issue[CONTROL_SAFETY] = read_request[CONTROL_SAFETY] && !read_request[CONTROL_DESK];
  assign issue_valid_r1 = |read_request;
  assign issue_port_r1 = !read_request[CONTROL_DESK];
  assign issue_decode_r1 = pl_reg_decode(read_addr[issue_port_r1]);
  assign reg_stats_addr = read_addr[issue_port_r1];

  pl_reg_read u_read (
      .decode           (issue_decode_r1),
      .port             (issue_port_r1),
      .cfg              (cfg_q),
      .init_done        (init_done),
      .walk_active      (kill_reg_walk_active),
      .ring_overflow    (kill_reg_ring_overflow),
      .epoch_written    (epoch_written),
      .scope_state      (kill_reg_scope_state),
      .nonce            (kill_reg_nonce),
      .error_addr       (error_addr),
      .table_cmd_word   (table_cmd_word),
      .table_index      (table_index),
      .table_data       (table_data),
      .open_buy_low     (open_buy_low),
      .open_sell_low    (open_sell_low),
      .open_buy_high    (open_buy_high_q),
      .open_sell_high   (open_sell_high_q),
      .ring_count       (kill_reg_ring_count),
      .ring_lost        (kill_reg_ring_lost),
      .ring_select      (ring_select_q),
      .mem_error_held   (mem_kill_held),
      .mem_error_word   (mem_error_word),
      .inject_index_word(inject_index_word),
      .inject_bits_word (inject_bits_word),
      .mem_count        (mem_count),
      .scrub_passes     (scrub_passes),
      .read_data        (local_data_r1),
      .read_error       (local_error_r1),
      .read_stats       (local_stats_r1),
      .read_ring        (local_ring_r1)
  );

  // Read ring entries in the first stage, so they arrive with the statistics word
  assign reg_kill_ring_read   = issue_valid_r1 && local_ring_r1;
  assign reg_kill_ring_select = ring_select_q[issue_port_r1];

  // Capture an open notional's high word when its low word is read, per port
  for (genvar a = 0; a < NUM_ACCOUNTS; a++) begin : g_open
    assign open_buy_low[a]  = lane_reg_open_buy[a][0+:WORD_W];
    assign open_sell_low[a] = lane_reg_open_sell[a][0+:WORD_W];
  end

  assign capture_buy_r1 = issue_valid_r1 && !local_error_r1
      && (issue_decode_r1.select == SEL_ACCOUNT || issue_decode_r1.select == SEL_TENANT)
      && 32'(issue_decode_r1.word) == ACCOUNT_OPEN_BUY_LO;
  assign capture_sell_r1 = issue_valid_r1 && !local_error_r1
      && (issue_decode_r1.select == SEL_ACCOUNT || issue_decode_r1.select == SEL_TENANT)
      && 32'(issue_decode_r1.word) == ACCOUNT_OPEN_SELL_LO;

  for (genvar p = 0; p < NUM_CONTROL_PORTS; p++) begin : g_capture
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_buy_high_q[p] <= '0;
      end else if (capture_buy_r1 && issue_port_r1 == 1'(p)) begin
        open_buy_high_q[p] <= lane_reg_open_buy[issue_decode_r1.index][WORD_W+:WORD_W];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_sell_high_q[p] <= '0;
      end else if (capture_sell_r1 && issue_port_r1 == 1'(p)) begin
        open_sell_high_q[p] <= lane_reg_open_sell[issue_decode_r1.index][WORD_W+:WORD_W];
      end
    end
  end

  // Pick up the statistics or ring word in the second read stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r2_q <= 1'b0;
    end else begin
      valid_r2_q <= issue_valid_r1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid_r1) begin
      port_r2_q <= issue_port_r1;
      data_r2_q <= local_data_r1;
      error_r2_q <= local_error_r1;
      stats_r2_q <= local_stats_r1;
      ring_r2_q <= local_ring_r1;
      ring_word_r2_q <= issue_decode_r1.word[1:0];
    end
  end

  assign ring_bits_r2 = kill_reg_ring_record;

  always_comb begin
    if (stats_r2_q) begin
      read_data_r2 = stats_reg_rdata;
    end else if (ring_r2_q) begin
      read_data_r2 = ring_bits_r2[ring_word_r2_q*WORD_W+:WORD_W];
    end else begin
      read_data_r2 = data_r2_q;
    end
  end
  assign read_done[CONTROL_DESK]   = valid_r2_q && port_r2_q == 1'(CONTROL_DESK);
  assign read_done[CONTROL_SAFETY] = valid_r2_q && port_r2_q == 1'(CONTROL_SAFETY);

endmodule
