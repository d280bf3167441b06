// Memory protection registers

module pl_mem_status
  import pl_pkg::*;
  import pl_control_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   write_apply,
    input  pl_reg_decode_t                         write_decode,
    input  logic           [AXIL_DATA_W-1:0]       write_data,
    output pl_inject_t                             reg_lane_inject,
    input  logic           [  NUM_LANES-1:0]       lane_reg_inject_done,
    input  logic           [  NUM_LANES-1:0]       lane_mem_event_valid,
    input  pl_mem_event_t  [  NUM_LANES-1:0]       lane_mem_event,
    input  logic           [  NUM_LANES-1:0]       lane_mem_scrub_pass,
    output logic                                   mem_kill_trip_valid,
    output pl_trip_t                               mem_kill_trip,
    output logic                                   mem_kill_held,
    output logic           [AXIL_DATA_W-1:0]       mem_error_word,
    output logic           [AXIL_DATA_W-1:0]       inject_index_word,
    output logic           [AXIL_DATA_W-1:0]       inject_bits_word,
    output pl_mem_counts_t [  NUM_LANES-1:0]       mem_count,
    output logic           [  NUM_LANES-1:0][31:0] scrub_passes
);

  localparam int unsigned COUNTER_W = 32;

  // MEM_ERROR and detail fields
  localparam int unsigned ERROR_INDEX_LSB = 0;
  localparam int unsigned ERROR_SYNDROME_LSB = 13;
  localparam int unsigned ERROR_LANE_BIT = 24;
  localparam int unsigned ERROR_TABLE_LSB = 28;
  localparam int unsigned ERROR_HELD_BIT = 31;
  localparam int unsigned DETAIL_LANE_BIT = 16;
  localparam int unsigned DETAIL_TABLE_LSB = 17;

  // INJECT_INDEX and INJECT_BITS fields
  localparam int unsigned INJECT_LANE_BIT = 16;
  localparam int unsigned INJECT_TABLE_LSB = 28;
  localparam int unsigned INJECT_ENABLE_LSB = 16;
  localparam int unsigned INJECT_ARMED_BIT = 31;

  logic clear;
  logic index_write;
  logic bits_write;
  logic inject_done;
  logic [NUM_LANES-1:0] lane_uncorrectable;
  logic record_lane;
  pl_mem_table_e record_table;
  logic [MEM_INDEX_W-1:0] record_index;
  logic [SYNDROME_W-1:0] record_syndrome;
  logic record_take;

  logic held_q;
  pl_mem_table_e table_q;
  logic lane_q;
  logic [MEM_INDEX_W-1:0] index_q;
  logic [SYNDROME_W-1:0] syndrome_q;

  pl_mem_table_e inject_table_q;
  logic inject_lane_q;
  logic [MEM_INDEX_W-1:0] inject_index_q;
  logic [1:0] inject_enable_q;
  logic [1:0][CODE_POS_W-1:0] inject_position_q;
  logic inject_armed_q;

  logic [NUM_LANES-1:0][MEM_COUNT_WORDS-1:0] count_event_q;
  logic [NUM_LANES-1:0] pass_event_q;
  pl_mem_counts_t [NUM_LANES-1:0] count_q;
  logic [NUM_LANES-1:0][COUNTER_W-1:0] pass_q;

  // Decode desk writes
  assign clear = write_apply && write_decode.select == SEL_MEM_ERROR_CLEAR;
  assign index_write = write_apply && write_decode.select == SEL_INJECT_INDEX;
  assign bits_write = write_apply && write_decode.select == SEL_INJECT_BITS;

  // Pick the word to record, lane 0 first
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_uncorrectable
    assign lane_uncorrectable[lane] = lane_mem_event_valid[lane] &&
        lane_mem_event[lane].uncorrectable != '0;
  end

  assign record_lane = !lane_uncorrectable[0];
  assign record_table = lane_mem_event[record_lane].table_id;
  assign record_index = lane_mem_event[record_lane].index;
  assign record_syndrome = lane_mem_event[record_lane].syndrome;

  // A clear in the cycle of a new word takes effect first, so the word is recorded and trips
  // rather than being lost between the clear and the next word.
  assign record_take = (!held_q || clear) && lane_uncorrectable != '0;

  // Hold the first uncorrectable word until the desk clears it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q     <= 1'b0;
      table_q    <= MEM_SLOT;
      lane_q     <= 1'b0;
      index_q    <= '0;
      syndrome_q <= '0;
    end else if (record_take || clear) begin
      held_q     <= record_take;
      table_q    <= record_take ? record_table : MEM_SLOT;
      lane_q     <= record_take && record_lane;
      index_q    <= record_take ? record_index : '0;
      syndrome_q <= record_take ? record_syndrome : '0;
    end
  end

  // Trip the global scope in the cycle the word is recorded
  always_comb begin
    mem_kill_trip = '0;
    mem_kill_trip.cause = CAUSE_MEMORY_ERROR;
    mem_kill_trip.scope = SCOPE_W'(SCOPE_GLOBAL);
    mem_kill_trip.detail[ERROR_INDEX_LSB+:MEM_INDEX_W] = record_index;
    mem_kill_trip.detail[DETAIL_LANE_BIT] = record_lane;
    mem_kill_trip.detail[DETAIL_TABLE_LSB+:2] = record_table;
  end

  assign mem_kill_trip_valid = record_take;
  assign mem_kill_held = held_q;

  // Show the record as MEM_ERROR reads it
  always_comb begin
    mem_error_word = '0;
    mem_error_word[ERROR_HELD_BIT] = held_q;
    mem_error_word[ERROR_TABLE_LSB+:2] = table_q;
    mem_error_word[ERROR_LANE_BIT] = lane_q;
    mem_error_word[ERROR_SYNDROME_LSB+:SYNDROME_W] = syndrome_q;
    mem_error_word[ERROR_INDEX_LSB+:MEM_INDEX_W] = index_q;
  end

  // Store the injection target
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_table_q <= MEM_SLOT;
      inject_lane_q  <= 1'b0;
      inject_index_q <= '0;
    end else if (index_write) begin
      inject_table_q <= pl_mem_table_e'(write_data[INJECT_TABLE_LSB+:2]);
      inject_lane_q  <= write_data[INJECT_LANE_BIT];
      inject_index_q <= write_data[MEM_INDEX_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_enable_q   <= '0;
      inject_position_q <= '0;
    end else if (bits_write) begin
      inject_enable_q   <= write_data[INJECT_ENABLE_LSB+:2];
      inject_position_q <= write_data[2*CODE_POS_W-1:0];
    end
  end

  // Disarm at the end of a done cycle. An arming write in that cycle is lost, because the
  // lane has already used the arming it saw.
  assign inject_done = lane_reg_inject_done != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_armed_q <= 1'b0;
    end else if (bits_write || inject_done) begin
      inject_armed_q <= bits_write && write_data[INJECT_ARMED_BIT] && !inject_done;
    end
  end

  assign reg_lane_inject.armed = inject_armed_q;
  assign reg_lane_inject.table_id = inject_table_q;
  assign reg_lane_inject.lane = inject_lane_q;
  assign reg_lane_inject.index = inject_index_q;
  assign reg_lane_inject.enable = inject_enable_q;
  assign reg_lane_inject.position = inject_position_q;

  // Show the injection registers as they read
  always_comb begin
    inject_index_word = '0;
    inject_index_word[INJECT_TABLE_LSB+:2] = inject_table_q;
    inject_index_word[INJECT_LANE_BIT] = inject_lane_q;
    inject_index_word[MEM_INDEX_W-1:0] = inject_index_q;
    inject_bits_word = '0;
    inject_bits_word[INJECT_ARMED_BIT] = inject_armed_q;
    inject_bits_word[INJECT_ENABLE_LSB+:2] = inject_enable_q;
    inject_bits_word[2*CODE_POS_W-1:0] = inject_position_q;
  end

  // Register the lane events once, so a counter shows a word 3 cycles after the decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_event_q <= '0;
      pass_event_q  <= '0;
    end else begin
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        for (int unsigned t = 0; t < MEM_TABLES; t++) begin
          count_event_q[lane][2*t] <= lane_mem_event_valid[lane] &&
              lane_mem_event[lane].corrected[t];
          count_event_q[lane][2*t+1] <= lane_mem_event_valid[lane] &&
              lane_mem_event[lane].uncorrectable[t];
        end
      end
      pass_event_q <= lane_mem_scrub_pass;
    end
  end

  // Count per lane and table, saturating. A desk write wins over a count in its cycle.
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    for (genvar w = 0; w < MEM_COUNT_WORDS; w++) begin : g_count
      logic count_write;
      logic count_step;

      assign count_write = write_apply && write_decode.select == SEL_MEM_COUNT &&
          write_decode.index == 5'(lane) && write_decode.word == 4'(w);
      assign count_step = count_event_q[lane][w] && count_q[lane][w] != '1;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q[lane][w] <= '0;
        end else if (count_write || count_step) begin
          count_q[lane][w] <= count_write ? write_data : count_q[lane][w] + 1'b1;
        end
      end
    end

    // Count completed scrub passes, wrapping
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pass_q[lane] <= '0;
      end else if (pass_event_q[lane]) begin
        pass_q[lane] <= pass_q[lane] + 1'b1;
      end
    end
  end

  assign mem_count = count_q;
  assign scrub_passes = pass_q;

endmodule
