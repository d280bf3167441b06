// Symbol table and reference-price feed

module pl_symbol_table
  import pl_pkg::*;
#(
    parameter  int unsigned SYMBOL_DEPTH  = NUM_SYMBOLS,
    localparam int unsigned SYMBOL_ADDR_W = (SYMBOL_DEPTH > 1) ? $clog2(SYMBOL_DEPTH) : 1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                init_done,
    output logic                sym_lane_init_done,
    input  logic                refprice_tvalid,
    output logic                refprice_tready,
    input  logic [  BEAT_W-1:0] refprice_tdata,
    input  logic                refprice_tlast,
    input  logic                lane_sym_read_s1,
    input  logic [SYMBOL_W-1:0] lane_sym_symbol_s1,
    input  logic                lane_sym_write_s0,
    input  logic [SYMBOL_W-1:0] lane_sym_write_symbol_s0,
    input  logic [  BAND_W-1:0] lane_sym_band_s0,
    input  logic                lane_sym_restricted_s0,
    output logic [ PRICE_W-1:0] sym_lane_price_s2,
    output logic [  BAND_W-1:0] sym_lane_band_s2,
    output logic                sym_lane_restricted_s2,
    output logic                sym_lane_price_valid_s2,
    output logic                lane_wdog_refprice,
    output logic                lane_stats_refprice_applied,
    output logic                lane_stats_refprice_gap
);

  localparam int unsigned ATTR_W = BAND_W + 1;
  localparam logic [SYMBOL_ADDR_W-1:0] LAST_SYMBOL = SYMBOL_ADDR_W'(SYMBOL_DEPTH - 1);

  typedef enum logic [1:0] {
    BEAT_FIRST  = 2'd0,
    BEAT_SECOND = 2'd1,
    BEAT_EXTRA  = 2'd2
  } beat_e;

  // ---------------------------------------------------------------------------
  // Initialization pass
  // ---------------------------------------------------------------------------

  logic                     init_done_q;
  logic [SYMBOL_ADDR_W-1:0] init_index_q;

  // Clear one symbol per cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_index_q <= '0;
      init_done_q  <= 1'b0;
    end else if (!init_done_q) begin
      init_index_q <= init_index_q + 1'b1;
      init_done_q  <= init_index_q == LAST_SYMBOL;
    end
  end

  assign sym_lane_init_done = init_done_q;

  // ---------------------------------------------------------------------------
  // Feed ingest
  // ---------------------------------------------------------------------------

  beat_e                   beat_q;
  logic       [BEAT_W-1:0] first_beat_q;
  logic                    beat_fire;
  logic                    record_done;
  logic                    record_good;
  pl_px_rec_t              record_now;

  logic                    apply_q;
  logic                    price_q;
  pl_px_rec_t              record_q;
  logic                    seq_known_q;
  logic       [      31:0] seq_expected_q;
  logic                    gap;
  logic                    in_range;
  logic                    wdog_q;
  logic                    stats_applied_q;
  logic                    stats_gap_q;

  assign refprice_tready = init_done;
  assign beat_fire = refprice_tvalid && init_done;

  // Track the beat within a record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= BEAT_FIRST;
    end else if (beat_fire) begin
      if (refprice_tlast) begin
        beat_q <= BEAT_FIRST;
      end else if (beat_q == BEAT_FIRST) begin
        beat_q <= BEAT_SECOND;
      end else begin
        beat_q <= BEAT_EXTRA;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire && beat_q == BEAT_FIRST) begin
      first_beat_q <= refprice_tdata;
    end
  end

  assign record_now = pl_px_unpack({refprice_tdata, first_beat_q});
  assign record_done = beat_fire && refprice_tlast;
  assign record_good = record_done && beat_q == BEAT_SECOND &&
      (record_now.rtype == PX_PRICE || record_now.rtype == PX_HEARTBEAT);

  // Register a well-formed record before applying it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_q <= 1'b0;
      price_q <= 1'b0;
    end else begin
      apply_q <= record_good;
      price_q <= record_good && record_now.rtype == PX_PRICE;
    end
  end

  always_ff @(posedge clk) begin
    if (record_good) begin
      record_q <= record_now;
    end
  end

  // Sequence check: the first price record after reset sets the expected number
  assign gap = price_q && seq_known_q && record_q.seq != seq_expected_q;
  assign in_range = 32'(record_q.symbol) < SYMBOL_DEPTH;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_known_q    <= 1'b0;
      seq_expected_q <= '0;
    end else if (price_q) begin
      seq_known_q    <= 1'b1;
      seq_expected_q <= record_q.seq + 1'b1;
    end
  end

  // Watchdog and statistics pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdog_q          <= 1'b0;
      stats_applied_q <= 1'b0;
      stats_gap_q     <= 1'b0;
    end else begin
      wdog_q          <= apply_q;
      stats_applied_q <= price_q;
      stats_gap_q     <= gap;
    end
  end

  assign lane_wdog_refprice = wdog_q;
  assign lane_stats_refprice_applied = stats_applied_q;
  assign lane_stats_refprice_gap = stats_gap_q;

  // ---------------------------------------------------------------------------
  // Price valid vector
  // ---------------------------------------------------------------------------

  logic [SYMBOL_DEPTH-1:0] price_valid_q;
  logic                    price_valid_s2_q;

  // A gap clears every bit, then the record's own bit is set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      price_valid_q <= '0;
    end else if (price_q) begin
      for (int unsigned i = 0; i < SYMBOL_DEPTH; i++) begin
        price_valid_q[i] <= (price_valid_q[i] && !gap) ||
            (in_range && record_q.symbol == SYMBOL_W'(i));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      price_valid_s2_q <= 1'b0;
    end else if (lane_sym_read_s1) begin
      price_valid_s2_q <= price_valid_q[lane_sym_symbol_s1[SYMBOL_ADDR_W-1:0]];
    end
  end

  assign sym_lane_price_valid_s2 = price_valid_s2_q;

  // ---------------------------------------------------------------------------
  // Price and attribute RAMs
  // ---------------------------------------------------------------------------

  logic                     price_write;
  logic [SYMBOL_ADDR_W-1:0] price_write_addr;
  logic [      PRICE_W-1:0] price_write_data;
  logic                     attr_write;
  logic [SYMBOL_ADDR_W-1:0] attr_write_addr;
  logic [       ATTR_W-1:0] attr_write_data;
  logic [       ATTR_W-1:0] attr_read_data;

  // Price written by the feed, cleared during initialization
  always_comb begin
    if (!init_done_q) begin
      price_write      = 1'b1;
      price_write_addr = init_index_q;
      price_write_data = '0;
    end else begin
      price_write      = price_q && in_range;
      price_write_addr = record_q.symbol[SYMBOL_ADDR_W-1:0];
      price_write_data = record_q.price;
    end
  end

  // Band and restricted flag written by table commands, cleared during initialization
  always_comb begin
    if (!init_done_q) begin
      attr_write      = 1'b1;
      attr_write_addr = init_index_q;
      attr_write_data = '0;
    end else begin
      attr_write      = lane_sym_write_s0;
      attr_write_addr = lane_sym_write_symbol_s0[SYMBOL_ADDR_W-1:0];
      attr_write_data = {lane_sym_restricted_s0, lane_sym_band_s0};
    end
  end

  pl_ram_1r1w #(
      .WIDTH(PRICE_W),
      .DEPTH(SYMBOL_DEPTH)
  ) u_price_ram (
      .clk         (clk),
      .read_enable (lane_sym_read_s1),
      .read_addr   (lane_sym_symbol_s1[SYMBOL_ADDR_W-1:0]),
      .read_data   (sym_lane_price_s2),
      .write_enable(price_write),
      .write_addr  (price_write_addr),
      .write_data  (price_write_data)
  );

  pl_ram_1r1w #(
      .WIDTH(ATTR_W),
      .DEPTH(SYMBOL_DEPTH)
  ) u_attr_ram (
      .clk         (clk),
      .read_enable (lane_sym_read_s1),
      .read_addr   (lane_sym_symbol_s1[SYMBOL_ADDR_W-1:0]),
      .read_data   (attr_read_data),
      .write_enable(attr_write),
      .write_addr  (attr_write_addr),
      .write_data  (attr_write_data)
  );

  assign sym_lane_band_s2 = attr_read_data[BAND_W-1:0];
  assign sym_lane_restricted_s2 = attr_read_data[BAND_W];

endmodule
