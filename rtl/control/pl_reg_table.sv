// Indirect table access

module pl_reg_table
  import pl_pkg::*;
  import pl_control_pkg::*;
#(
    localparam int unsigned DATA_WORDS = TABLE_DATA_W / AXIL_DATA_W
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic           [NUM_CONTROL_PORTS-1:0]                   write_apply,
    input  pl_reg_decode_t [NUM_CONTROL_PORTS-1:0]                   write_decode,
    input  logic           [NUM_CONTROL_PORTS-1:0][ AXIL_DATA_W-1:0] write_data,
    output logic           [NUM_CONTROL_PORTS-1:0]                   table_busy,
    output logic           [NUM_CONTROL_PORTS-1:0][ AXIL_DATA_W-1:0] table_cmd_word,
    output logic           [NUM_CONTROL_PORTS-1:0][    HANDLE_W-1:0] table_index,
    output logic           [NUM_CONTROL_PORTS-1:0][TABLE_DATA_W-1:0] table_data,
    output logic                                                     reg_lane_req_valid,
    output pl_table_req_t                                            reg_lane_req,
    input  logic                                                     lane_reg_req_ready,
    input  logic                                                     lane_reg_rsp_valid,
    input  pl_table_rsp_t                                            lane_reg_rsp
);

  // TABLE_CMD fields
  localparam int unsigned CMD_TABLE_LSB = 0;
  localparam int unsigned CMD_WRITE_BIT = 4;
  localparam int unsigned CMD_REPAIR_BIT = 5;
  localparam int unsigned CMD_GO_BIT = 8;
  localparam int unsigned CMD_ERROR_BIT = 9;
  localparam int unsigned CMD_MEM_ERROR_BIT = 10;

  logic [NUM_CONTROL_PORTS-1:0][1:0] table_id_q;
  logic [NUM_CONTROL_PORTS-1:0] write_q;
  logic [NUM_CONTROL_PORTS-1:0] repair_q;
  logic [NUM_CONTROL_PORTS-1:0] error_q;
  logic [NUM_CONTROL_PORTS-1:0] mem_error_q;
  logic [NUM_CONTROL_PORTS-1:0] pending_q;
  logic [NUM_CONTROL_PORTS-1:0] busy_q;
  logic [NUM_CONTROL_PORTS-1:0][HANDLE_W-1:0] index_q;
  logic [NUM_CONTROL_PORTS-1:0][TABLE_DATA_W-1:0] data_q;

  logic [NUM_CONTROL_PORTS-1:0] cmd_write;
  logic [NUM_CONTROL_PORTS-1:0] go;
  logic [NUM_CONTROL_PORTS-1:0] go_refused;
  logic [NUM_CONTROL_PORTS-1:0] response;
  logic [NUM_CONTROL_PORTS-1:0] load;

  logic req_valid_q;
  pl_table_req_t req_q;
  logic slot_free;

  // Load the desk's command first when both wait
  assign slot_free = !req_valid_q || lane_reg_req_ready;
  assign load[CONTROL_DESK] = slot_free && pending_q[CONTROL_DESK];
  assign load[CONTROL_SAFETY] = slot_free && pending_q[CONTROL_SAFETY] && !pending_q[CONTROL_DESK];

  for (genvar p = 0; p < NUM_CONTROL_PORTS; p++) begin : g_port
    logic [1:0] new_table;
    logic new_write;
    logic new_repair;

    assign cmd_write[p] = write_apply[p] && write_decode[p].select == SEL_TABLE_CMD;
    assign new_table = write_data[p][CMD_TABLE_LSB+:2];
    assign new_write = write_data[p][CMD_WRITE_BIT];
    assign new_repair = write_data[p][CMD_REPAIR_BIT];
    assign go[p] = cmd_write[p] && write_data[p][CMD_GO_BIT];

    // Refuse safety-port writes here, without a lane slot
    assign go_refused[p] = new_write && p == CONTROL_SAFETY;
    assign response[p] = lane_reg_rsp_valid && lane_reg_rsp.requester == 1'(p);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_id_q[p] <= '0;
        write_q[p]    <= 1'b0;
        repair_q[p]   <= 1'b0;
      end else if (cmd_write[p]) begin
        table_id_q[p] <= new_table;
        write_q[p]    <= new_write;
        repair_q[p]   <= new_repair;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[p] <= 1'b0;
      end else if (go[p] || load[p]) begin
        pending_q[p] <= go[p] && !go_refused[p];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_q[p] <= 1'b0;
      end else if (go[p] || response[p]) begin
        busy_q[p] <= go[p] && !go_refused[p];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        error_q[p] <= 1'b0;
      end else if (go[p]) begin
        error_q[p] <= go_refused[p];
      end else if (response[p]) begin
        error_q[p] <= lane_reg_rsp.error;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mem_error_q[p] <= 1'b0;
      end else if (go[p] || response[p]) begin
        mem_error_q[p] <= !go[p] && lane_reg_rsp.mem_error;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        index_q[p] <= '0;
      end else if (write_apply[p] && write_decode[p].select == SEL_TABLE_INDEX) begin
        index_q[p] <= write_data[p][HANDLE_W-1:0];
      end
    end

    // Load data words from register writes and from lane read results
    for (genvar w = 0; w < DATA_WORDS; w++) begin : g_data
      logic word_write;
      assign word_write = write_apply[p] && write_decode[p].select == SEL_TABLE_DATA
          && write_decode[p].index == 5'(w);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          data_q[p][w*AXIL_DATA_W+:AXIL_DATA_W] <= '0;
        end else if (response[p] && !write_q[p]) begin
          data_q[p][w*AXIL_DATA_W+:AXIL_DATA_W] <= lane_reg_rsp.rdata[w*AXIL_DATA_W+:AXIL_DATA_W];
        end else if (word_write) begin
          data_q[p][w*AXIL_DATA_W+:AXIL_DATA_W] <= write_data[p];
        end
      end
    end

    // Assemble the command word as read back
    always_comb begin
      table_cmd_word[p] = '0;
      table_cmd_word[p][CMD_TABLE_LSB+:2] = table_id_q[p];
      table_cmd_word[p][CMD_WRITE_BIT] = write_q[p];
      table_cmd_word[p][CMD_REPAIR_BIT] = repair_q[p];
      table_cmd_word[p][CMD_GO_BIT] = busy_q[p];
      table_cmd_word[p][CMD_ERROR_BIT] = error_q[p];
      table_cmd_word[p][CMD_MEM_ERROR_BIT] = mem_error_q[p];
    end
  end

  assign table_busy  = busy_q;
  assign table_index = index_q;
  assign table_data  = data_q;

  // Hold the request towards the lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (slot_free) begin
      req_valid_q <= |pending_q;
    end
  end

  always_ff @(posedge clk) begin
    if (|load) begin
      req_q.requester <= load[CONTROL_SAFETY];
      req_q.table_id  <= pl_table_e'(table_id_q[load[CONTROL_SAFETY]]);
      req_q.write     <= write_q[load[CONTROL_SAFETY]];
      req_q.repair    <= write_q[load[CONTROL_SAFETY]] && repair_q[load[CONTROL_SAFETY]];
      req_q.index     <= index_q[load[CONTROL_SAFETY]];
      req_q.wdata     <= data_q[load[CONTROL_SAFETY]];
    end
  end

  assign reg_lane_req_valid = req_valid_q;
  assign reg_lane_req = req_q;

endmodule
